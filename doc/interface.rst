Chalcocite-L2 interface
=======================

Chalcocite-L2 is an inclusive L2 cache of 2 MiB shared by eight RISC-V cores.
It has 16 ways, 64-byte lines and four banks, and it keeps a precise MESI
directory of the L1 copies. It is seen from outside through eight core ports,
two AXI4 master ports to memory, one AXI4 slave port for I/O and an APB4
register port. Every port is synchronous to one clock (``clk``, 575 MHz) and
the block has one active-low reset (``rst_n``).

We describe here what can be observed at those ports. The microarchitecture
is in the Chalcocite-L2 architecture document.

Parameters and build options
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 16 20 10 54

   * - parameter
     - values
     - default
     - effect
   * - ``BANKS``
     - 1, 2, 4
     - 4
     - Number of banks. Capacity is ``BANKS`` x ``SETS`` x 16 ways x 64 B.
   * - ``SETS``
     - power of two, at least 2
     - 512
     - Sets per bank. The layout build uses 128, tests use 4 to 16.
   * - ``HAS_PREFETCH``
     - 0, 1
     - 1
     - With 1 the L2 prefetches lines for the cores enabled in ``PF_CTRL``\ *i*,
       which are all disabled after reset. With 0 no prefetch is ever made.
   * - ``HAS_ATOMICS``
     - 0, 1
     - 1
     - With 1 the banks execute AMOs as described in Far atomics. With 0
       every AMO is answered with AmoResult and status UNSUPP.
   * - ``HAS_IO``
     - 0, 1
     - 1
     - With 1 the AXI slave port is I/O coherent. With 0 it answers every
       burst with DECERR. Both are described in AXI slave behaviour.
   * - ``HAS_ECC``
     - 0, 1
     - 1
     - With 0 no check bits are stored, no ECC event is ever reported and
       status ECC_ERR is never returned.
   * - ``HAS_COUNTERS``
     - 0, 1
     - 1
     - With 0 the performance counters are left out. The error counters
       (``CNT_*`` registers) are present in every build.

A unit that is left out keeps every pin of the top level. Its outputs are
driven to their idle values and its requests are answered as listed above.
``BUILD`` (register 0x008) tells software which units are present.

Ports
-----

Direction is given as seen from the L2. Per-core signals are vectors over the
eight cores, with the field of core *c* at ``sig[c*W +: W]``. The AXI master
signals are vectors over the two ports in the same way.

Clock, reset and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 8 10 57

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - The only clock.
   * - ``rst_n``
     - in
     - 1
     - Active-low reset, asserted asynchronously, released through a two-flop
       synchronizer.
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any bit of ``INT_STATUS & INT_ENABLE`` is
       set.

Core ports
~~~~~~~~~~

Each core port has a pair of link-ready levels and five channels. Widths are
per core. The top-level vector is eight times as wide.

.. list-table::
   :header-rows: 1
   :widths: 26 8 8 58

   * - port
     - dir
     - width
     - meaning
   * - ``core_link_core_ready``
     - in
     - 1
     - The core is out of reset and ready to return credits.
   * - ``core_link_l2_ready``
     - out
     - 1
     - The L2 port of this core is out of reset.
   * - **REQ**
     -
     -
     - core to L2, one request per cycle
   * - ``core_req_valid``
     - in
     - 1
     - A request this cycle. Needs a REQ credit.
   * - ``core_req_opcode``
     - in
     - 2
     - ReadShared 0, ReadUnique 1, CleanUnique 2, AMO 3
   * - ``core_req_addr``
     - in
     - 44
     - Physical byte address. For a read, PA[5] names the critical half and
       PA[4:0] are ignored. For an AMO, the naturally aligned operand address.
   * - ``core_req_txn``
     - in
     - 6
     - Transaction ID, returned on the response.
   * - ``core_req_amo_op``
     - in
     - 4
     - swap 0, add 1, and 2, or 3, xor 4, min 5, max 6, minu 7, maxu 8
   * - ``core_req_amo_size``
     - in
     - 1
     - 0 for 32 bits, 1 for 64 bits
   * - ``core_req_amo_data``
     - in
     - 64
     - AMO operand. A 32-bit operation uses bits 31:0.
   * - ``core_req_credit``
     - out
     - 1
     - One REQ credit returned this cycle.
   * - **SNP**
     -
     -
     - L2 to core, one snoop per cycle
   * - ``core_snp_valid``
     - out
     - 1
     - A snoop this cycle.
   * - ``core_snp_opcode``
     - out
     - 1
     - SnpShared 0, SnpInvalidate 1
   * - ``core_snp_addr``
     - out
     - 38
     - Line address (PA[43:6]).
   * - ``core_snp_stag``
     - out
     - 8
     - Snoop tag {bank[1:0], index[5:0]}, returned on the snoop response.
   * - ``core_snp_credit``
     - in
     - 1
     - One SNP credit returned this cycle.
   * - **SRSP**
     -
     -
     - core to L2, one beat per cycle
   * - ``core_srsp_valid``
     - in
     - 1
     - A beat this cycle. The first beat of a message needs an SRSP credit.
   * - ``core_srsp_opcode``
     - in
     - 3
     - SnpRespI 0, SnpRespS 1, SnpRespIData 2, SnpRespSData 3, WriteBack 4,
       Evict 5
   * - ``core_srsp_addr``
     - in
     - 38
     - Line address, on every message.
   * - ``core_srsp_stag``
     - in
     - 8
     - Snoop tag, on snoop responses only.
   * - ``core_srsp_txn``
     - in
     - 6
     - Transaction ID, on WriteBack and Evict only. Returned on the WbAck.
   * - ``core_srsp_last``
     - in
     - 1
     - Last beat of the message.
   * - ``core_srsp_data``
     - in
     - 256
     - Data beat. Half 0 (bytes 0-31) first, then half 1.
   * - ``core_srsp_credit``
     - out
     - 1
     - One SRSP message credit returned this cycle.
   * - **RSP**
     -
     -
     - L2 to core, one beat per cycle
   * - ``core_rsp_valid``
     - out
     - 1
     - A beat this cycle.
   * - ``core_rsp_opcode``
     - out
     - 3
     - DataShared 0, DataUnique 1, UpgradeAck 2, WbAck 3, AmoResult 4
   * - ``core_rsp_status``
     - out
     - 2
     - OKAY 0, BUS_ERR 1, ECC_ERR 2, UNSUPP 3
   * - ``core_rsp_txn``
     - out
     - 6
     - Transaction ID of the request, or of the WriteBack or Evict.
   * - ``core_rsp_ctag``
     - out
     - 7
     - Completion tag {bank[1:0], tracker[4:0]}. Valid on DataShared,
       DataUnique and UpgradeAck.
   * - ``core_rsp_half``
     - out
     - 1
     - Which half of the line this beat carries.
   * - ``core_rsp_last``
     - out
     - 1
     - Last beat of the message.
   * - ``core_rsp_data``
     - out
     - 256
     - Data beat. AmoResult carries the old value in bits 63:0.
   * - ``core_rsp_credit``
     - in
     - 1
     - One RSP message credit returned this cycle.
   * - **ACK**
     -
     -
     - core to L2, one CompAck per cycle
   * - ``core_ack_valid``
     - in
     - 1
     - A CompAck this cycle. Needs an ACK credit.
   * - ``core_ack_ctag``
     - in
     - 7
     - Completion tag copied from the grant.
   * - ``core_ack_credit``
     - out
     - 1
     - One ACK credit returned this cycle.

AXI4 master ports
~~~~~~~~~~~~~~~~~

There are two master ports with the prefix ``mem_axi_``. Every signal is a
vector over the two ports. Port *p* serves banks 2\ *p* and 2\ *p*\ +1 when
``BANKS`` is 4, bank *p* when ``BANKS`` is 2, and port 0 serves bank 0 when
``BANKS`` is 1. An unused port keeps its valid signals low and its ready
signals high.

.. list-table::
   :header-rows: 1
   :widths: 12 48 40

   * - channel
     - signals (width)
     - values driven by the L2
   * - AW
     - ``awvalid`` out, ``awready`` in, ``awid`` (6), ``awaddr`` (44),
       ``awlen`` (8), ``awsize`` (3), ``awburst`` (2), ``awcache`` (4),
       ``awprot`` (3)
     - AWLEN 1, AWSIZE 5, AWBURST INCR, AWADDR the line base, AWCACHE 0011,
       AWPROT 000
   * - W
     - ``wvalid`` out, ``wready`` in, ``wdata`` (256), ``wstrb`` (32),
       ``wlast``
     - half 0 then half 1, WSTRB all ones, WLAST on the second beat
   * - B
     - ``bvalid`` in, ``bready`` out, ``bid`` (6), ``bresp`` (2)
     - BREADY high out of reset
   * - AR
     - ``arvalid`` out, ``arready`` in, ``arid`` (6), ``araddr`` (44),
       ``arlen`` (8), ``arsize`` (3), ``arburst`` (2), ``arcache`` (4),
       ``arprot`` (3)
     - ARLEN 1, ARSIZE 5, ARBURST WRAP, ARADDR the line base plus 32 times
       the critical half, ARCACHE 0011, ARPROT 000
   * - R
     - ``rvalid`` in, ``rready`` out, ``rid`` (6), ``rdata`` (256),
       ``rresp`` (2), ``rlast``
     - RREADY high out of reset

AXI4 slave port
~~~~~~~~~~~~~~~

The I/O port has the prefix ``io_axi_`` and is a single AXI4 slave.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - channel
     - signals (width), direction seen from the L2
   * - AW
     - ``awvalid`` in, ``awready`` out, ``awid`` (6), ``awaddr`` (44),
       ``awlen`` (8), ``awsize`` (3), ``awburst`` (2), ``awlock`` (1),
       ``awcache`` (4), ``awprot`` (3), all in except ``awready``
   * - W
     - ``wvalid`` in, ``wready`` out, ``wdata`` (256), ``wstrb`` (32),
       ``wlast`` in
   * - B
     - ``bvalid`` out, ``bready`` in, ``bid`` (6) out, ``bresp`` (2) out
   * - AR
     - ``arvalid`` in, ``arready`` out, ``arid`` (6), ``araddr`` (44),
       ``arlen`` (8), ``arsize`` (3), ``arburst`` (2), ``arlock`` (1),
       ``arcache`` (4), ``arprot`` (3), all in except ``arready``
   * - R
     - ``rvalid`` out, ``rready`` in, ``rid`` (6), ``rdata`` (256),
       ``rresp`` (2), ``rlast`` out

APB4 slave port
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 8 10 62

   * - port
     - dir
     - width
     - meaning
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``apb_paddr``
     - in
     - 12
     - Byte address. Bits 1:0 are ignored.
   * - ``apb_pwdata``
     - in
     - 32
     - Write data
   * - ``apb_pstrb``
     - in
     - 4
     - Byte lanes written. A lane with its strobe low keeps its value.
   * - ``apb_pprot``
     - in
     - 3
     - Ignored
   * - ``apb_prdata``
     - out
     - 32
     - Read data, valid in the access phase
   * - ``apb_pready``
     - out
     - 1
     - Low in reset and outside access phases. High in the first cycle of an access phase, with one wait state for an offset from 0x400 to 0x7FF and one more for an access whose setup phase fell inside reset
   * - ``apb_pslverr``
     - out
     - 1
     - Unmapped address or write to a read-only register

Addresses and banks
-------------------

The line address LA is PA[43:6]. A line belongs to exactly one bank, which is
chosen by folding the lowest line-address bits with the lowest tag bits. Any
line can then be rebuilt from its bank, set and stored tag. With
``SW = log2(SETS)``:

.. list-table::
   :header-rows: 1
   :widths: 10 34 26 30

   * - BANKS
     - bank
     - set
     - tag
   * - 1
     - 0
     - LA[SW-1:0]
     - LA[37:SW]
   * - 2
     - LA[0] xor LA[SW+1]
     - LA[SW:1]
     - LA[37:SW+1]
   * - 4
     - LA[1:0] xor LA[SW+3:SW+2]
     - LA[SW+1:2]
     - LA[37:SW+2]

In the full-size build the bank is LA[1:0] xor LA[12:11], the set is LA[10:2]
and the tag is LA[37:11] (27 bits). The RTL computes the same fields with
``cl2_bank_of``, ``cl2_set_of`` and ``cl2_tag_of``. The reference model
computes them on its own from this table.

Core port protocol
------------------

Credits
~~~~~~~

Every channel is flow controlled by credits. A sender may send only while it
holds a credit, and every credit counter starts at zero. The receiver hands
out its credits as one-cycle pulses on the credit wire, at most one per cycle.
A credit pulse in cycle *N* can be used for a send in cycle *N*\ +1.

.. list-table::
   :header-rows: 1
   :widths: 12 18 18 52

   * - channel
     - credits held by
     - count
     - returned by the receiver
   * - REQ
     - core
     - 3
     - when the request has left the L2 port's request pool for its bank
   * - SNP
     - L2
     - chosen by the L1, 1 to 15
     - when the L1 has taken the snoop
   * - SRSP
     - core
     - 2 messages
     - when the whole message has left the L2 port toward its bank
   * - RSP
     - L2
     - chosen by the L1, 1 to 15
     - when the L1 has taken the whole message
   * - ACK
     - core
     - 4
     - two cycles after the CompAck's valid cycle

A credit stands for one message. A data message takes one credit for both of
its beats.

Credits start flowing at link-up:

- ``core_link_l2_ready`` is low while the L2 is in reset and high from cycle
  R + 1.
- A side returns credits only while it is out of reset and sees the other
  side's level high. After both levels are high each receiver hands out its
  full count, one credit per cycle.
- The L2 hands out REQ credits only after every bank has finished its tag
  initialization (``STATUS.INIT_DONE``). SRSP and ACK credits do not wait for
  it.
- A core that sees ``core_link_l2_ready`` fall must drop every credit it holds
  and all its state for the L2. Cores and the L2 are reset together. In this
  release a core must not lower ``core_link_core_ready`` while the L2 is out
  of reset.

Messages and beats
~~~~~~~~~~~~~~~~~~

Requests, snoops, snoop responses without data, UpgradeAck, WbAck, AmoResult
and CompAck take one beat. DataShared, DataUnique, SnpRespIData, SnpRespSData
and WriteBack take two beats on consecutive cycles, and nothing else is sent
on that channel between them.

- On RSP the critical half goes first. It is PA[5] of the request, also when a
  CleanUnique is answered with DataUnique. ``core_rsp_half`` names the half of
  each beat, and ``core_rsp_last`` is set on the second.
- On SRSP half 0 goes first. Opcode, address, tag and ID are repeated on both
  beats and ``core_srsp_last`` is set on the second.
- A single-beat message has ``last`` set.
- AmoResult returns the old memory value in ``core_rsp_data[63:0]``. For a
  32-bit operation it is sign-extended from bit 31. The other data bits are
  zero.
- The data of a message whose status is not OKAY is undefined and must be
  ignored.

Tags and IDs
~~~~~~~~~~~~

The L2 never interprets a transaction ID. It copies ``core_req_txn`` to the
response of the request and ``core_srsp_txn`` of a WriteBack or Evict to its
WbAck. The snoop tag and the completion tag are opaque to the L1, which
returns them unchanged. Their bank field is the global bank number, and it is
zero in the bits above the bank count.

Responses carry no order. A WbAck can reach the core ahead of a grant that
the same bank sent before it, which is safe because the core has at most one
transaction outstanding per line.

Every DataShared, DataUnique and UpgradeAck carries a completion tag and must
be answered with exactly one CompAck. This holds for every status, error
statuses included. The completion tag names a completion-tracker entry of the
bank, and its tracker field takes any value from 0 to 31. The entry stays busy
until the CompAck arrives.

Status codes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 8 40 38

   * - status
     - code
     - meaning
     - carried by
   * - OKAY
     - 0
     - normal completion
     - every response
   * - BUS_ERR
     - 1
     - the fill read from memory returned SLVERR or DECERR
     - DataShared, DataUnique, AmoResult
   * - ECC_ERR
     - 2
     - the data came from a data-array read with an uncorrectable word
     - DataShared, DataUnique, AmoResult
   * - UNSUPP
     - 3
     - AMO and no AMO unit in the build
     - AmoResult

A DataShared or DataUnique with BUS_ERR or ECC_ERR still has two beats,
still carries a completion tag and still needs a CompAck. The core does not
install the line, and the directory does not record it as a holder.
UpgradeAck and WbAck are always OKAY.

Request service order
~~~~~~~~~~~~~~~~~~~~~

Each bank serves the requests offered to it in rotations. Within a rotation
the oldest eligible request among the sources not yet served in that rotation
is taken, and a new rotation starts when every waiting source has been served.
Requests of two cores that reach the L2 port in the same cycle count the lower
core as older. A request that stays eligible therefore waits for at most 16
requests of other sources (two rotations over the eight cores and the I/O
port, because a prefetch is taken only in a slot that no other source can
use) before it is taken. A request is eligible when the bank has a free MSHR, a response slot
for the requester and, for a core, a free completion-tracker entry.

L1 obligations
~~~~~~~~~~~~~~

A compliant L1 follows these rules. The testbench L1 agents obey them and
check the L2 against the guarantees that follow.

#. It sends on REQ, SRSP and ACK only while it holds a credit, and counts its
   credits from zero after every link-up.
#. It hands out at least 1 and at most 15 SNP credits and RSP credits (15 is
   the specification's limit). It returns each of them when the snoop or
   message has been taken, without waiting for anything on another channel.
#. It sinks every RSP beat. The two beats of a data message arrive on
   consecutive cycles.
#. It answers every snoop, without waiting for any of its own outstanding
   requests, with the state it holds when it answers:

   - M: SnpRespIData, or SnpRespSData to a SnpShared
   - E: SnpRespI or SnpRespIData, or SnpRespS or SnpRespSData to a SnpShared
   - S: SnpRespI, or SnpRespS to a SnpShared
   - I, including a line whose WriteBack or Evict has not yet had its WbAck:
     SnpRespI

   After an S response it holds the line in S, after an I response in I.
   Snoop responses may be sent in any order.
#. It sends a CompAck for every DataShared, DataUnique and UpgradeAck, after
   the last beat, without waiting for anything else.
#. It has at most one transaction outstanding per line. A request is
   outstanding until its CompAck is sent (or its AmoResult is received), and a
   WriteBack or Evict until its WbAck is received.
#. It never drops a line silently. A line in M leaves with a WriteBack, a line
   in E or S with an Evict.
#. It sends CleanUnique only for a line it holds in S, and accepts a
   DataUnique in reply (the line was taken away in the meantime).
#. It installs no line from a response whose status is not OKAY.
#. It keeps the order of its SRSP messages. A WriteBack or Evict sent before a
   snoop response for the same line must reach the L2 first.
#. It keeps its transaction IDs unique among its outstanding transactions if
   it needs to match responses. The L2 does not check them.
#. An AMO address is naturally aligned to its size.

The L2 in turn guarantees:

- It never snoops a core for a line while a grant of that line to that core
  waits for its CompAck.
- It never has two snoops outstanding to one core for one line.
- It accepts every SRSP message and every CompAck without waiting for any
  request, MSHR or response credit of a request.
- A snoop it has decided to send is always sent, also when a WriteBack or
  Evict of that core for that line has overtaken it. The core then answers
  SnpRespI.

Coherence
---------

Directory entry
~~~~~~~~~~~~~~~

Each line in the L2 has a valid tag and a 13-bit directory entry:

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - bits
     - field
     - meaning
   * - 2:0
     - owner
     - core that holds the line in E or M
   * - 3
     - owner valid
     - an owner exists. The sharer vector is then zero.
   * - 11:4
     - sharers
     - one bit per core that holds the line in S
   * - 12
     - dirty
     - the L2 copy is newer than memory

The L2 cannot tell E from M, because the change from E to M is silent in the
L1. We name the directory states as follows, with *r* the requesting core and
*o* any other core:

- **Absent**: the line is in no tag, MSHR or victim entry of its bank.
- **Uncached**: the line is in the L2 and in no L1.
- **Shared**: at least one sharer, no owner.
- **Owned**: one owner, no sharers.

Inclusion holds at all times. A line held by any L1 is in the tag array, in an
MSHR that has not installed it yet, or in a victim entry whose
back-invalidation is still running.

Requests
~~~~~~~~

The table gives the outcome of each request when the line has no MSHR or
victim entry at work on it. Otherwise the transient rules below apply first.
"Fill" means a memory read into a newly allocated way. Snoop data is written
into the L2 (dirty is set) and forwarded to the requester without a memory
access.

.. list-table::
   :header-rows: 1
   :widths: 13 19 21 23 24

   * - request
     - directory before
     - snoops
     - response to *r*
     - directory after
   * - ReadShared
     - Absent
     - none
     - fill, DataUnique
     - owner *r*
   * - ReadShared
     - Uncached
     - none
     - DataUnique, or DataShared while another reader waits (see Readers
       waiting together)
     - owner *r*, or *r* a sharer with DataShared
   * - ReadShared
     - Shared, *r* not a sharer
     - none
     - DataShared
     - *r* added to the sharers
   * - ReadShared
     - Owned by *o*
     - SnpShared to *o*
     - DataShared, with *o*'s data if it sent any
     - *r* a sharer, *o* a sharer if it answered S, dirty set if data
       came back
   * - ReadUnique
     - Absent
     - none
     - fill, DataUnique
     - owner *r*
   * - ReadUnique
     - Uncached
     - none
     - DataUnique
     - owner *r*
   * - ReadUnique
     - Shared
     - SnpInvalidate to every sharer but *r*
     - DataUnique after every snoop response
     - owner *r*
   * - ReadUnique
     - Owned by *o*
     - SnpInvalidate to *o*
     - DataUnique, with *o*'s data if it sent any
     - owner *r*, dirty set if data came back
   * - CleanUnique
     - Shared, *r* a sharer
     - SnpInvalidate to every other sharer (none if *r* is alone)
     - UpgradeAck after every snoop response
     - owner *r*
   * - CleanUnique
     - Absent, Uncached, Shared without *r*, Owned by *o*
     - as ReadUnique
     - DataUnique
     - owner *r*
   * - AMO
     - any, no AMO unit
     - none
     - AmoResult UNSUPP
     - unchanged
   * - AMO
     - Absent
     - none
     - fill, AmoResult with the old value
     - no L1 holder, dirty set
   * - AMO
     - Uncached
     - none
     - AmoResult with the old value
     - no L1 holder, dirty set
   * - AMO
     - Shared
     - SnpInvalidate to every sharer, *r* included
     - AmoResult after every snoop response
     - no L1 holder, dirty set
   * - AMO
     - Owned by any core, *r* included
     - SnpInvalidate to the owner
     - AmoResult, applied to the owner's data if it sent any
     - no L1 holder, dirty set

A compliant L1 never sends a ReadShared for a line it holds, nor a ReadUnique
or CleanUnique for a line it owns. If it does, the L2 answers from its own copy
without a snoop (DataShared to a sharer, DataUnique or UpgradeAck to the
owner) and leaves the directory unchanged. The data may then be stale.

Far atomics
~~~~~~~~~~~

An AMO (REQ opcode 3) is executed in the L2, in the bank that holds the line.
It carries one of the nine RISC-V A-extension operations in
``core_req_amo_op``, a size in ``core_req_amo_size`` and an operand in
``core_req_amo_data``. The answer is one AmoResult beat with the value the
memory word held before the operation in ``core_rsp_data[63:0]``. A 32-bit
AMO takes its operand from bits 31:0, changes only its four bytes, and returns
the old value sign-extended to 64 bits. The compares of min and max are
signed, those of minu and maxu unsigned. AmoResult carries no completion tag
and needs no CompAck.

Before an AMO changes its line, the bank makes the L2 copy the only one:

- If any L1 holds the line, the requester included, every copy is
  invalidated with SnpInvalidate first, and dirty data returned by the owner
  is what the AMO works on.
- On a miss the line is filled from memory first, evicting a victim as for
  any miss.
- The line ends dirty in the L2, with no owner and no sharers.

AMOs never merge. AMOs to one line, and every other request to that line,
take effect one at a time in the order they reach the bank, and a request
that reaches the bank after an AMO sees its result. No other request to the
line is served between the read and the write of an AMO.

.. list-table::
   :header-rows: 1
   :widths: 34 12 54

   * - case
     - status
     - effect
   * - aligned, no uncorrectable word in the line
     - OKAY
     - old value returned, line written
   * - build with ``HAS_ATOMICS`` = 0, or ``core_req_amo_op`` above 8
     - UNSUPP
     - no snoop, no fill, line and directory unchanged
   * - address not a multiple of the size (PA[1:0] for 32 bits, PA[2:0]
       for 64 bits)
     - BUS_ERR
     - no snoop, no fill, line and directory unchanged, no error logged
   * - fill returned SLVERR or DECERR
     - BUS_ERR
     - line not installed, nothing written, fill bus error logged
   * - uncorrectable word anywhere in the line
     - ECC_ERR
     - L1 copies already invalidated, line kept as it was, nothing written,
       uncorrectable error logged

With a status other than OKAY, ``core_rsp_data`` carries no value. A
corrected word is repaired by the AMO's write, because the whole line is
written back with fresh check bits.

WriteBack and Evict
~~~~~~~~~~~~~~~~~~~

WriteBack and Evict are matched by address, first against the active MSHR and
the victim entries of the bank and then against the tags. While an MSHR or
victim entry holds a line, its copy of the directory entry and data is the one
that is checked and updated.

.. list-table::
   :header-rows: 1
   :widths: 14 30 40 16

   * - message
     - holder check
     - effect
     - response
   * - WriteBack
     - *r* is the owner
     - data written, dirty set, owner cleared
     - WbAck OKAY
   * - Evict
     - *r* is the owner or a sharer
     - *r* removed, data unchanged
     - WbAck OKAY
   * - WriteBack
     - *r* is not the owner (Absent included)
     - data dropped, *r* removed if it is a sharer, protocol error logged
     - WbAck OKAY
   * - Evict
     - *r* holds nothing (Absent included)
     - message dropped, protocol error logged
     - WbAck OKAY

Snoop responses
~~~~~~~~~~~~~~~

A snoop response is matched by its snoop tag. One that matches no outstanding
snoop is dropped. At the core port a snoop is outstanding from the cycle in
which it is sent on SNP until the core answers it, so a response sent before
that cycle answers no snoop, and the core's later answer is the one that
counts. An answer acts on the snooped line, whatever its address field holds.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - snoop
     - response
     - effect on the snooped core *o*
   * - SnpShared
     - SnpRespS
     - *o* becomes a sharer
   * - SnpShared
     - SnpRespSData
     - *o* becomes a sharer, data written and dirty set
   * - either
     - SnpRespI
     - *o* removed
   * - either
     - SnpRespIData
     - *o* removed, data written and dirty set
   * - SnpInvalidate
     - SnpRespS, SnpRespSData
     - not from a compliant L1. Treated as SnpRespI or SnpRespIData.

Transient states and race rules
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Only one MSHR per line is active at a time, and while it is active it is the
home of the line. A request that finds the line busy takes its own MSHR and
waits in a chain behind the active one, in order of arrival at the bank. When
the active MSHR retires it wakes the next waiter, which replays through the
directory. The rules below fix the races. The RTL, the protocol model and the
testbench follow them alike.

- **Grant and snoop.** Every grant allocates a completion-tracker entry (line,
  core) that lives until its CompAck. A snoop to that core for that line is
  held until the entry is freed.
- **WriteBack or Evict crossing a snoop.** SRSP messages are always accepted
  and never wait for an MSHR. A WriteBack or Evict that meets an MSHR or
  victim entry snooping the same core for the same line is the data, or the
  clean reply, of that snoop. The SnpRespI that follows only closes the snoop.
- **MSHR as the home.** Until an MSHR has installed its fill or written its
  result, it holds the data and directory state of the line. WriteBacks,
  Evicts and snoop responses for the line update the MSHR, and the install
  writes the merged result.
- **Merging.** A ReadShared that misses may merge onto the active MSHR of a
  ReadShared miss from another core, and only before that MSHR has sent its
  first grant. A fill with more than one requester grants DataShared to all of
  them, and all become sharers. ReadUnique, CleanUnique and AMO never merge.
  Once any grant has gone out, later requests wait in the chain.
- **Readers waiting together.** A ReadShared that is granted while another
  ReadShared of its line, from another core or the I/O port, waits in the
  line's chain gets DataShared, also when no L1 holds the line. Its core
  becomes a sharer and not the owner, so the waiting reader is later served
  without a snoop. This holds for a grant from the L2 copy, including the
  grant after the requester's own snoops. A ReadShared that misses and has no
  merged requester is still answered by its fill as in the Requests table,
  and a reader chained behind it snoops it if it still holds the line.
- **Eviction.** A miss allocates a way, and the victim's L1 copies are
  back-invalidated with SnpInvalidate from a victim entry. A dirty victim is
  written to memory.
- **Request meeting a victim.** A request for a line held by a victim entry,
  or for the line of a way already chosen as a victim by an older miss still
  in the pipeline, is a miss that waits behind the eviction. After the
  back-invalidation it takes the entry's data if the entry has any (the line
  was dirty or a snoop returned data) and installs the line dirty. Otherwise
  memory is current and the miss reads memory.
- **Fill forwarding.** A fill is sent to the requester straight from the R
  beats only when its way is held, a response credit is free, the second beat
  arrived in the cycle after the first and both beats are OKAY. Otherwise the
  requester is answered from the line buffer at install. A beat sent to a core
  is therefore never followed by an error on the same grant.

At the ports a test sees the rule for readers waiting together as follows:

- The reader gets DataShared with OKAY, two beats and a completion tag, and
  sends its CompAck as for any grant.
- From then on the core is a sharer. A ReadShared of another core is answered
  DataShared with no snoop to it, a ReadUnique of another core sends it
  SnpInvalidate, its own CleanUnique is answered UpgradeAck, and its Evict is
  accepted without a protocol error.
- Whether a reader waited in the chain depends on the timing inside the bank.
  A reference model therefore accepts DataShared or DataUnique for a
  ReadShared of a line that no L1 holds while another ReadShared of that line
  (a core's ReadShared sent on REQ, or an I/O read) is outstanding and has not
  yet been answered. Otherwise DataShared is given only as the Requests table
  says.

Order at one line
~~~~~~~~~~~~~~~~~

Operations of one line take effect in the order in which the bank takes them.
An operation that parks (for snoops, a fill, a way, a victim entry or its
merge result) stays the home of its line, and every later operation of the
line waits in the chain behind it and replays in arrival order. A parked
operation is therefore never passed by a later operation of its line. The
exceptions are these:

- A ReadShared that merges onto a ReadShared miss is answered with its fill.
- WriteBack, Evict and snoop responses never wait in a chain (see Transient
  states and race rules).
- An AMO refused at its first pass and a prefetch of a line that is present
  or on its way are answered or dropped at once.
- A by-way maintenance operation joins the chain of its line only once it
  has found the line in the tags. Its order against operations of that line
  that reach the bank while it looks is free.

The order in which operations of different sources reach the bank is free.
An I/O write line waits in the I/O port until every earlier burst of its
AWID has completed, so two writes of one line with different AWIDs can reach
the bank in either order, whatever their AW order. The line then holds the
data of the one that reached the bank last. Core requests that reached the
bank behind a parked I/O write wait for it even when a later I/O write of
the same line completes first.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - meeting
     - outcome
   * - Two cores request one line
     - The order in which they reach the bank is free. The first takes the
       MSHR. A ReadShared behind a ReadShared miss merges before the first
       grant. Every other request waits in the chain and replays in arrival
       order. A ReadShared granted while another ReadShared waits gets
       DataShared (Readers waiting together).
   * - One core, two transactions on one line
     - Not allowed (L1 obligation 6).
   * - Two I/O writes of one line with different AWIDs
     - Order free. They are written in the order in which they reach the
       bank, which can differ from AW order (Order at one line).
   * - I/O write and a core request of one line
     - Order free between the ports. The bank serves them in arrival order,
       and a request behind a parked I/O write waits for it.
   * - Request and a WriteBack or Evict of another core's copy
     - Order free. If the WriteBack is processed first the line is dirty in
       the L2 and no snoop is sent. Otherwise the snoop crosses the WriteBack,
       the WriteBack supplies the data and the SnpRespI closes the snoop.
   * - Request and the eviction of its line
     - The request is a miss behind the eviction. It takes the victim data if
       there is any, otherwise it reads memory after the back-invalidation.
   * - Request hitting a way chosen as victim by an older miss in the last
       cycles of the pipeline
     - Treated as a miss behind that eviction, as above.
   * - Sharer's CleanUnique and back-invalidation of the line
     - The sharer answers SnpRespI. The CleanUnique is a miss behind the
       eviction and is answered with DataUnique.
   * - Snoop and grant to one core for one line
     - The snoop is held until the CompAck of the grant.
   * - Snoop and the core's own WriteBack or Evict of the line
     - The WriteBack or Evict arrives first and supplies the data or clean
       reply. The core answers the snoop SnpRespI.
   * - Fill and a bus error
     - The line is not installed and its way is released. Every requester
       merged on the MSHR gets BUS_ERR, waiters replay, and a fill bus error
       is logged.
   * - Misses allocating in one set of one bank with every way pinned
     - Each miss waits for a way. All waiters of the set are woken whenever a
       pin on a way of that set is released (install, fill error, upgrade or
       snoop completion, victim retirement) and on any partition mask write.
       Woken waiters replay oldest first. One that finds no way waits again.
   * - Partition mask write and a waiting miss
     - The write wakes every waiting miss. A request entering the bank
       pipeline two or more cycles after the APB access phase uses the new
       mask. Earlier requests may use either. A zero mask means all ways.
   * - AR or AW for a line with an outstanding write on the port
     - Held until the B of that write.
   * - Two banks of one AXI port miss in one cycle
     - Both ARs are issued, one per cycle. The order between the banks is
       free. The second AR is one cycle later than the first.
   * - R beats of different reads
     - Any order and any interleaving is accepted.
   * - SRSP messages of several cores to one bank
     - One message at a time per bank. The order between cores is free, the
       order of one core's messages is kept.
   * - Snoop responses and WriteBacks against MSHR installs and completions
     - MSHR work gets at least one of every four non-read cycles while it
       waits. SRSP messages still drain within a bound.
   * - New requests against MSHR completions
     - When both wait, new requests get three of every four read windows.
   * - Error events in one cycle
     - All are counted. The event of the lowest bank is logged, and on a tie
       the lower error type.
   * - ``ERR_CLEAR`` write and an error in the same cycle
     - The clear happens first and the error is logged.
   * - ``INT_STATUS`` clear and an event on the same bit in the same cycle
     - The bit stays set.
   * - Counter write and an event in the same cycle
     - The written value is kept and the event is not counted.
   * - Reset and traffic
     - Every transaction is dropped. See Reset.
   * - Request in the first cycle after reset
     - The core holds no REQ credit yet, so the request waits for its
       credits, which follow ``STATUS.INIT_DONE``.

AXI master behaviour
--------------------

A miss reads its line with one WRAP burst of two 32-byte beats that starts at
the critical half. A dirty victim is written with one INCR burst of two beats,
half 0 first. The L2 never issues narrow, partial or exclusive accesses.

- Every outstanding read on a port has its own ARID and every outstanding
  write its own AWID. IDs are reused only after the last R beat or the B.
  Memory may therefore return R and B in any order, and R beats of different
  reads may interleave.
- The first W beat of a write is never sent before the AW of that write has
  been accepted, and writes send their W beats in AW order.
- The port keeps every write in its write table from the AW until the B. An
  AR or AW whose line matches a write in the table waits until that B. A read
  and a write of one line, or two writes of one line, are therefore never
  outstanding together on a port.
- RREADY and BREADY are high whenever the block is out of reset.
- RRESP and BRESP of EXOKAY are treated as OKAY.
- ARID is the bank within the port (bit 5, 0 when the port serves one bank)
  and the MSHR of the miss (bits 4:0).
- A fill error reaches the bank with its kind, so the bank can tell DECERR
  from SLVERR for the I/O read rules in AXI slave behaviour.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - event
     - outcome
   * - SLVERR or DECERR on either beat of a fill
     - Line not installed, way released, every requester merged on the MSHR
       gets BUS_ERR, one fill bus error logged for the line.
   * - SLVERR or DECERR on a write
     - Write table entry freed, writeback bus error logged with the line
       address. The data of that write is lost. A maintenance operation or
       flush that waits for the write ends with BUS_ERR or ``FLUSH_ERR`` (see
       Maintenance).
   * - Uncorrectable error on a dirty victim
     - Data written to memory as read, uncorrectable error logged with the
       address.
   * - Uncorrectable error on a clean victim
     - No memory write, because memory holds the line. The line leaves the
       L2 and the uncorrectable error is logged with the address.
   * - Uncorrectable word read from a victim RAM for the memory write of a
       dirty victim
     - Data written to memory as read, with the flipped data bits. An
       uncorrectable error is logged with the address and the syndrome of
       the lowest failing word of that read. A maintenance operation that
       wrote the line ends with ECC_ERR.
   * - Single-bit error read from a victim RAM
     - Corrected data used, corrected error logged with the address and
       syndrome.
   * - Uncorrectable word read from a victim RAM for a miss that takes the
       entry's data
     - Uncorrectable error logged with the address and the syndrome of the
       lowest failing word of that read. The line is installed dirty with
       the word as read and poisoned. The miss then reads the installed line
       like a hit, so it is answered as for an uncorrectable error on a read
       or on the line of an AMO, and a second uncorrectable error is logged
       with syndrome 03h.
   * - Corrected or uncorrectable error in the array copy of a line whose
       owner returns data on a snoop
     - The owner's data is used and replaces the copy, the answer is OKAY,
       and the error is logged with its syndrome.
   * - Uncorrectable error on a read for a core
     - Response status ECC_ERR, uncorrectable error logged. The line stays in
       the L2 unchanged.
   * - Uncorrectable error on the line of an AMO
     - AmoResult ECC_ERR, uncorrectable error logged. Nothing is written and
       the line stays in the L2 unchanged.
   * - Uncorrectable error found by the scrubber
     - Uncorrectable error logged, line left unchanged. Every later pass logs
       it again until the line is rewritten or evicted.
   * - Corrected error on any read
     - Corrected data used, one corrected error logged per line read. The
       array keeps the error until the line is next written.
   * - Corrected error found by the scrubber or on the line of an AMO
     - Corrected error logged, and the line is written back with fresh check
       bits (for an AMO with its new word).
   * - WriteBack or Evict whose core holds nothing
     - Dropped, WbAck sent, protocol error logged.

An evicted line waits in a victim entry of its bank, which keeps the data
read from the array and any data an L1 returned in two victim RAMs with their
own check bits. A victim RAM is read only for the memory write of a dirty
victim and for a miss that takes the entry's data, so an error in a clean
victim's copy is never seen. A word that was already uncorrectable in the
array is stored as read with fresh check bits, so its victim RAM read reports
nothing more. Such an entry is not handed to a miss unless an L1 has since
returned the line's data. Victim RAM errors are counted in ``CNT_ECC_CORR``
and ``CNT_ECC_UNCORR`` but not in the bank's performance events 11 and 12,
which count data-array reads.

A poisoned word is stored in the data array with check bits 0 and 1 of its
fresh code inverted. A read of it finds syndrome 03h and reports the word as
uncorrectable, like any other uncorrectable word in the array, until the line
is next written. The line is dirty, so its eviction writes the word to memory
as read and logs the error again. With ``HAS_ECC`` = 0 no word is poisoned.

AXI slave behaviour
-------------------

With ``HAS_IO`` = 1 the slave port is I/O coherent. A read returns the
current value of every byte it covers, also when a core holds the line dirty,
and a write is seen by every core once its B has been sent. Each burst is
split into line operations, one for every run of consecutive beats that fall
in one 64-byte line, and every operation goes to the bank of its line. The
lines of one burst are served in parallel.

- INCR bursts of 1 to 256 beats and WRAP bursts of 2, 4, 8 or 16 beats are
  served with any AxSIZE up to 5 (32 bytes), with narrow transfers and with
  an unaligned INCR start address.
- An R beat carries the 32-byte half of the line that holds the beat, so the
  bytes of a narrow or unaligned beat are on their AXI byte lanes.
- A write takes the strobed bytes of each beat. Strobes outside the byte
  lanes of the beat are ignored. A line in which the burst strobes no byte
  is not accessed.
- Reads keep AR order within an ARID. Reads with different ARIDs finish in any
  order and their R beats may interleave. A burst that is sending keeps the R
  channel while its data is ready.
- ARREADY is low while the port holds two read lines of one bank that the
  bank has not yet taken, so a master that keeps ARVALID high has at most
  two reads waiting for a loaded bank. The first line of a burst counts from
  its AR handshake and a later line from the cycle the port reaches it in
  its burst. A line stops counting in the cycle after its bank takes it,
  also when it then waits for memory. The port keeps up to 64 read bursts and
  32 read lines per bank (64 with ``BANKS`` = 1) open. A burst stops counting
  when the port picks its last beat for the R channel. A bank takes no line
  of the port while the port holds 16 of the bank's MSHRs, so at most 18
  lines of one bank are taken at once and the others wait untaken. Once
  those are in use, further reads wait in a two-entry AR queue and then at
  ARREADY.
- Writes keep AW order within an AWID, both for their B and for when their
  data becomes visible. No line of a write burst is written before every
  earlier write burst with the same AWID has been completed, in every bank.
  Writes with different AWIDs proceed in parallel.
- Reads and writes are not ordered against each other. A read issued after
  the B of a write returns the written data.
- A write burst gets its B once every line of it has been written. The B
  carries the worst response over its lines, ranking DECERR above SLVERR and
  SLVERR above OKAY.
- AxLOCK = 1 is an ordinary access answered OKAY, so an exclusive access
  always fails. AxCACHE and AxPROT are ignored.
- The number of W beats of a burst is AWLEN+1, and WLAST is not checked. W
  beats may be sent before their AW.
- All ready signals stay low in reset and until ``STATUS.INIT_DONE`` is set.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - case
     - outcome
   * - FIXED burst, AxBURST of 3, AxSIZE above 5, WRAP of another length or
       with an address not aligned to AxSIZE, INCR that crosses a 4 KB
       boundary
     - No access. A read gets ARLEN+1 beats of zero data with SLVERR. A write
       takes its W beats and gets one B with SLVERR.
   * - The fill of a line from memory returns DECERR on either beat
     - DECERR on the R beats of that line, also when the other beat got
       SLVERR. A write leaves the line unchanged
       and its burst gets DECERR.
   * - The fill of a line returns SLVERR, or the line has an uncorrectable
       ECC error
     - SLVERR on the R beats of that line. A write leaves the line unchanged
       and its burst gets at least SLVERR.

The data of an R beat that carries the error of its line is undefined.

The bank keeps the kind of a failed fill with the line's MSHR, from
``axm_r_dec`` of the AXI master, which is valid with ``axm_r_err``. An I/O read
or write whose fill returned DECERR is answered to the slave port with status
code 3 (DEC_ERR), and one whose fill returned SLVERR with BUS_ERR, so that
RRESP and BRESP follow the table above. A core request with either fill error
is answered BUS_ERR.

With ``HAS_IO`` = 0 the port is a DECERR responder. Every write burst is
accepted and answered with one B of DECERR (BID equal to AWID) after its last
W beat, with the bursts answered in AW order. W beats are counted by WLAST.
Every read is answered with ARLEN+1 beats of zero data and DECERR (RID equal
to ARID), with RLAST on the last beat. All ready signals stay low in reset and
until ``STATUS.INIT_DONE`` is set.

Registers
---------

Registers are 32 bits wide at byte offsets on the APB port. An access to an
unmapped offset or a write to a read-only register gets PSLVERR and has no
effect, and so does a maintenance command that is refused (see Maintenance).
Reads of the write-only registers ``ERR_CLEAR``, ``MNT_CMD`` and
``FLUSH_CTRL`` return zero without an error. Bits not listed read zero and
ignore writes. A write takes effect at the end of its access phase and is seen
by a read in the next transfer.

An access to an offset from 0x400 to 0x7FF (``PERF_CTRL``, the performance
counters and the unmapped offsets between them) has one wait state, in which
the counters are read from the address registered in the setup phase. Every
other offset answers in the first cycle of the access phase. A read of an
offset outside 0x400 to 0x7FF returns the register as it stands in its setup
phase.

The registers of a unit left out of the build stay mapped. They read zero and
ignore writes, and they never answer PSLVERR. This covers ``SCRUB_INTERVAL``
and ``SCRUB_PASSES`` with ``HAS_ECC`` = 0, ``PF_CTRL``\ *i* and
``PF_THRESHOLD`` with ``HAS_PREFETCH`` = 0, and every register from 0x400 to
0x7FF with ``HAS_COUNTERS`` = 0. The counters of banks at or above ``BANKS``
behave the same way, as do the ECC event counters without ECC and the
prefetch event counters without the prefetcher. The offsets from 0x400 to
0x7FF that hold no register answer PSLVERR in every build, so the address map
does not depend on ``HAS_COUNTERS``.

.. list-table::
   :header-rows: 1
   :widths: 13 18 8 14 47

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x434C3200
     - identification
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     - release
   * - 0x008
     - ``BUILD``
     - RO
     - by build
     - [2:0] BANKS, [7:4] log2(SETS), [8] prefetcher, [9] atomics, [10] I/O
       port, [11] ECC, [12] counters. Each unit bit is the value of its
       ``HAS_*`` parameter, so the default build reads 0x00001F94 and the
       build with every option left out reads 0x00000094.
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - [0] INIT_DONE, every bank has finished tag initialization
   * - 0x010
     - ``INT_STATUS``
     - RW1C
     - 0
     - [0] ECC corrected, [1] ECC uncorrectable, [2] fill bus error, [3]
       writeback bus error, [4] protocol error, [5] maintenance operation
       done, [6] flush done
   * - 0x014
     - ``INT_ENABLE``
     - RW
     - 0
     - same bits as ``INT_STATUS``
   * - 0x020 + 4\ *i*
     - ``PART_MASK_CORE``\ *i*, *i* = 0..7
     - RW
     - 0
     - [15:0] ways core *i* may allocate, 0 means all ways
   * - 0x040
     - ``PART_MASK_IO``
     - RW
     - 0
     - [15:0] ways the I/O port may allocate, 0 means all ways
   * - 0x080
     - ``ERR_INFO``
     - RO
     - 0
     - [0] VALID, [3:1] TYPE (1 corrected, 2 uncorrectable, 3 fill bus, 4
       writeback bus, 5 protocol), [15:8] SYNDROME, [17:16] BANK
   * - 0x084
     - ``ERR_ADDR_LO``
     - RO
     - 0
     - PA[31:0] of the logged error, line aligned
   * - 0x088
     - ``ERR_ADDR_HI``
     - RO
     - 0
     - [11:0] PA[43:32] of the logged error
   * - 0x08C
     - ``ERR_CLEAR``
     - WO
     - 0
     - writing 1 to bit 0 clears ``ERR_INFO.VALID``
   * - 0x090
     - ``CNT_ECC_CORR``
     - RW
     - 0
     - corrected errors
   * - 0x094
     - ``CNT_ECC_UNCORR``
     - RW
     - 0
     - uncorrectable errors
   * - 0x098
     - ``CNT_BUS_ERR``
     - RW
     - 0
     - fill and writeback bus errors
   * - 0x09C
     - ``CNT_PROTO_ERR``
     - RW
     - 0
     - protocol errors
   * - 0x0A0
     - ``ERR_OVERFLOW``
     - RW
     - 0
     - error events counted but not logged
   * - 0x0C0
     - ``SCRUB_INTERVAL``
     - RW
     - 0
     - [23:0] cycles from the bank's take of one scrub operation to the offer
       of the next, 0 stops the scrubber
   * - 0x0C4
     - ``SCRUB_PASSES``
     - RW
     - 0
     - scrub passes finished, one for each bank that has scrubbed all its
       rows
   * - 0x100
     - ``MNT_CMD``
     - WO
     - 0
     - [2:0] OP, a write starts a maintenance operation
   * - 0x104
     - ``MNT_STATUS``
     - RO
     - 0x00000001
     - [0] BUSY, a command would be refused now, [1] FLUSH, a flush is
       running, [5:4] OP_STATUS, status of the last operation, [6]
       FLUSH_ERR, the last flush met an uncorrectable word or a failed
       memory write (see Flush)
   * - 0x108
     - ``MNT_ADDR_LO``
     - RW
     - 0
     - [31:6] PA[31:6] for the by-address operations
   * - 0x10C
     - ``MNT_ADDR_HI``
     - RW
     - 0
     - [11:0] PA[43:32] for the by-address operations
   * - 0x110
     - ``MNT_ROW``
     - RW
     - 0
     - [3:0] WAY, [19:4] SET, [25:24] BANK for the by-way operations. SET
       bits from log2(SETS) up and BANK bits from log2(BANKS) up read 0.
   * - 0x120
     - ``FLUSH_CTRL``
     - WO
     - 0
     - writing 1 to bit 0 starts a flush
   * - 0x124
     - ``FLUSH_PROGRESS``
     - RO
     - 0
     - sets finished by the running or last flush, 0 to ``BANKS`` x
       ``SETS``
   * - 0x200 + 4\ *i*
     - ``PF_CTRL``\ *i*, *i* = 0..7
     - RW
     - 0x00000110
     - [0] ENABLE, prefetch for core *i*, [6:4] DEGREE, lines per window,
       1 to 7, [11:8] DISTANCE, strides from the miss to the first line of a
       window, 1 to 15
   * - 0x220
     - ``PF_THRESHOLD``
     - RW
     - 24
     - [5:0] a bank takes prefetches while fewer of its MSHRs than this are
       busy, 0 to 32
   * - 0x400
     - ``PERF_CTRL``
     - RW
     - 0
     - [0] FREEZE, [1] CLEAR (write 1, reads 0)
   * - 0x480 + 8\ *c*
     - ``PERF_CORE_REQ``\ *c*, *c* = 0..7
     - RW
     - 0
     - requests taken from core *c*
   * - 0x4C0 + 16\ *p*
     - ``PERF_AXI_RD``\ *p*, *p* = 0..1
     - RW
     - 0
     - AR handshakes on AXI master port *p*
   * - 0x4C8 + 16\ *p*
     - ``PERF_AXI_WR``\ *p*, *p* = 0..1
     - RW
     - 0
     - AW handshakes on AXI master port *p*
   * - 0x600 + 0x80\ *b* + 8\ *e*
     - ``PERF_BANK``\ *b*\ ``_``\ *e*, *b* = 0..3, *e* = 0..12
     - RW
     - 0
     - event *e* of bank *b* (table below)

A DEGREE or DISTANCE written as 0 is stored as 1, and a PF_THRESHOLD above 32
is stored as 32. The register header in ``sw/`` gives the same offsets and
fields to software.

Error log
~~~~~~~~~

Every error event sets its ``INT_STATUS`` bit and increments its counter.
Each bank can report up to four events in one cycle and each AXI master one,
and all of them are counted. The first event while ``ERR_INFO.VALID`` is 0 is
logged in ``ERR_INFO`` and ``ERR_ADDR``, and later events leave the log alone
until ``ERR_CLEAR`` is written. Among the events of one cycle the lowest bank
is logged, then the lowest type. At equal type a data-array read is logged
ahead of a victim RAM read, and an event reported by the bank ahead of a
writeback error reported by its AXI master. An event in the cycle that
``ERR_CLEAR`` is written is logged.

Every event that is not logged adds one to ``ERR_OVERFLOW``. As long as no
count was written or saturated, the number of events logged plus
``ERR_OVERFLOW`` therefore equals the sum of the four ``CNT_*`` counters.
SYNDROME is the ECC syndrome of the lowest failing 64-bit word for ECC events
and 0 for the others. BANK is the bank of the line. ``irq`` follows
``INT_STATUS & INT_ENABLE`` one cycle later.

Counters
~~~~~~~~

The error counters, ``ERR_OVERFLOW`` and ``SCRUB_PASSES`` are 32 bits wide and
saturate at 0xFFFFFFFF. The performance counters are 48 bits wide and wrap to
zero. Every count takes the written value on a write, byte lanes included. A
write to a count in the cycle it would add an event keeps the written value,
and that event is not counted. For a performance counter this holds for a
write to either half.

Each performance counter sits at two offsets, bits 31:0 at +0 and bits 47:32
in [15:0] at +4. A read returns the count as it stands at the start of its
access phase. A read of the low half keeps bits 47:32 of the same count.
A read of the high half that directly follows it, with no other register read
in between, returns the kept bits, so the two reads give the count of a single
cycle. A read of the high half at any other time returns the current bits
47:32.

``PERF_AXI_RD`` and ``PERF_AXI_WR`` count a handshake two cycles after it,
and the rules above refer to that cycle.

While ``PERF_CTRL.FREEZE`` is 1 no performance counter counts. Counting stops
with the write that sets FREEZE and resumes with the write that clears it.
Writing 1 to CLEAR sets every performance counter to zero at the end of the
write. FREEZE and CLEAR do not touch the error counts.

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - *e*
     - bank event
     - counted once per
   * - 0
     - hit
     - core or I/O request that hits on its first pass through the pipeline
   * - 1
     - miss
     - core or I/O request that misses on its first pass through the pipeline
   * - 2
     - eviction
     - valid line chosen as a victim
   * - 3
     - dirty writeback
     - victim or maintenance write to memory
   * - 4
     - snoop
     - snoop sent to a core
   * - 5
     - cache-to-cache forward
     - request answered with data returned by another core's snoop
   * - 6
     - way prediction right
     - early read of the predicted way that is used
   * - 7
     - way prediction wrong
     - early read of the predicted way that is not used
   * - 8
     - MSHRs full
     - cycle with every MSHR of the bank busy
   * - 9
     - prefetch issued
     - prefetch taken by the bank
   * - 10
     - prefetch hit
     - demand request that hits a line brought in by a prefetch
   * - 11
     - ECC corrected
     - data-array line read with a corrected word, in this bank
   * - 12
     - ECC uncorrectable
     - data-array line read with an uncorrectable word, in this bank

Maintenance
-----------

Software cleans and invalidates lines through the maintenance registers. An
operation works on one line, named by its address or by its bank, set and
way, and a flush works on every line of every bank. The cores see maintenance
only through snoops, which follow the Coherence rules like any other.

.. list-table::
   :header-rows: 1
   :widths: 8 26 66

   * - OP
     - operation
     - effect
   * - 0
     - clean by address
     - The line at ``MNT_ADDR``. A core that holds it in E or M gets
       SnpShared and keeps it in S. If the line is dirty in the L2, or the
       snoop returns data, the line is written to memory. The line stays in
       the L2, clean.
   * - 1
     - clean and invalidate by address
     - The line at ``MNT_ADDR``. Every core that holds it gets
       SnpInvalidate. Dirty data, from the L2 or a snoop, is written to
       memory and the line leaves the L2.
   * - 2
     - clean by way
     - As operation 0, for the line held in ``MNT_ROW``
   * - 3
     - clean and invalidate by way
     - As operation 1, for the line held in ``MNT_ROW``

A by-address operation goes to the bank of its line (see Addresses and
banks). A line that is not in the L2, or a way that holds no line, needs no
work and the operation ends with OKAY.

Only one operation or flush runs at a time. Writing ``MNT_CMD``, or
``FLUSH_CTRL`` with bit 0 set, gets PSLVERR and has no effect while an
operation or a flush runs and until ``STATUS.INIT_DONE`` is 1. An OP above 3
always gets PSLVERR. ``MNT_STATUS.BUSY`` reads 1 whenever a command would be
refused. Commands ignore PSTRB.

An operation has ended when every snoop it sent has been answered and every
memory write that makes its lines current has received its B. For a
by-address operation these are the writes of its line that the bank handed
to its AXI master before it finished the operation. For a by-way operation
they are the writes of every line of its set that the bank handed over by
then, which includes the write of every victim of that set chosen before
``MNT_CMD`` was written. Then ``MNT_STATUS.BUSY`` falls, ``OP_STATUS`` takes the
status of the operation and ``INT_STATUS`` bit 5 is set, all in the same
cycle. A testbench can check at that point that memory, as updated by the
writes that have received their B, holds for the line the operation works on
the data the line had when ``MNT_CMD`` was written, or data written to it
later.

The status is BUS_ERR when a write of the operation's line (by way, of its
set) in the same bank gets SLVERR or DECERR in a B that arrives on the AXI
port between the access phase of the ``MNT_CMD`` write and the fourth cycle
before ``BUSY`` falls. This covers every write the operation waits for whose
B comes after the command. Otherwise the status is ECC_ERR when the line
held an uncorrectable word, which was then written as read, and OKAY in
every other case. Every error is also logged as usual.

A failed write is not repeated. After a clean whose write failed, the line
stays in the L2 and in the cores as the clean left it, with the dirty bit
cleared, and memory may not hold its data. A later eviction does not write
it again, so software that needs the data must read the line while it is
still cached. After a clean and invalidate whose write failed, the data is
lost.

A by-way operation on a way that a miss in flight has taken works on the
line the tags still hold for that way, which is the miss's victim. It waits
for that victim entry to retire and then for the miss to install, finds the
line gone and ends with OKAY once the victim's write has its B. The line the
miss brings in is not cleaned. A way that was empty when the miss took it
ends the operation at once with OKAY.

Flush
~~~~~

Writing 1 to ``FLUSH_CTRL`` bit 0 starts a flush. Every bank cleans and
invalidates all of its sets and ways (operation 3), set 0 first and ways 0 to
15 within a set, and the banks work in parallel. Requests from the cores and
the I/O port are served as usual during the flush.

``FLUSH_PROGRESS`` is set to 0 at the start. It then counts the finished
operations of each bank in units of 16, added over the banks, so it never
decreases during a flush and reads exactly ``BANKS`` x ``SETS`` at the end.

A flush has ended when every bank has walked all of its rows and every
memory write that a bank handed to its AXI master before its own walk was
done has received its B. Then ``MNT_STATUS.FLUSH`` and ``BUSY`` fall and
``INT_STATUS`` bit 6 is set in the same cycle. ``FLUSH_ERR`` reads 1 when an
operation of the flush ended with ECC_ERR, or when a write that the flush
waited for got SLVERR or DECERR in a B after the access phase of the
``FLUSH_CTRL`` write. It reads 0 when neither happened and no memory write
got SLVERR or DECERR between that access phase and the end. Any other
failed write in that time, such as one a bank handed over after its walk
was done, may set it or not.

A flush guarantees the following. When ``INT_STATUS`` bit 6 is set, memory
as updated by the writes that have received their B holds, for every line,
the data the line had when the flush started or data written to the line
later. A line that was dirty anywhere in the block, in the L2 or in a core,
when the flush started, and that no store, AMO or I/O write has changed
since, is therefore in memory with its latest data. A line fetched into a
way after the flush has passed that way may still be cached at the end. A
line written during the flush may or may not have reached memory. With no
traffic during the flush the L2 and the cores hold no line at the end.

I/O-port writes are not held or ordered by a flush. An I/O write whose B was
sent before ``FLUSH_CTRL`` was written is in the L2 or in memory at the
start and is covered like a core store. One that arrives while the flush
runs counts as a later write, full-line or partial alike, so each byte of
its line in memory is the byte at the start or a byte written since. The
write reaches memory by the end only when the walk of its bank passes the
line's way after the write, or the line is evicted and its write handed over
before that bank's walk is done. Otherwise the line stays dirty in the L2,
and it may be cached again at the end.

Reset
-----

The block has one clock domain and one reset, and a reset always covers the
whole block. ``rst_n`` is asserted asynchronously and released through a
two-flop synchronizer. We call the first cycle out of reset cycle R. Cycle R
begins with the second rising edge of ``clk`` at which ``rst_n`` is high.

While in reset, every output is at its reset value:
``core_link_l2_ready``, all valid and credit outputs, all AXI valid and ready
outputs, ``apb_pready``, ``apb_pslverr`` and ``irq`` are low. No port accepts
a transfer while the logic behind it is in reset. The one exception is a memory
port with no bank behind it (port 1 of a one-bank build), which ties RREADY and
BREADY high and every other output low, in reset and after it. It never issues
a transaction, so an R or B seen there is a protocol violation by the memory.

Reset clears all control state, drops every transaction in flight and leaves
the cache empty. RAM contents are not reset. From cycle R each bank writes its
tag and directory arrays invalid, one set per cycle, which takes ``SETS``
cycles (512 at full size). ``STATUS.INIT_DONE`` reads 1 no later than cycle
R + ``SETS`` + 3.

- ``core_link_l2_ready`` is high from cycle R + 1. SRSP and ACK credits are
  handed out once ``core_link_core_ready`` is high too. REQ credits follow
  ``STATUS.INIT_DONE``.
- A core that wants to send a request in cycle R holds no credit, so the
  request waits for its credits.
- An access phase in cycle R or later completes, with ``apb_pready`` driven
  from reset state and the registered setup phase. An access whose setup
  phase fell before cycle R is registered in cycle R. It completes in cycle
  R + 1, or R + 2 from 0x400 to 0x7FF. The registers hold their reset values.
- RREADY and BREADY are high from cycle R. The I/O port's ready signals stay
  low until ``STATUS.INIT_DONE``.
- Cores, memory and the I/O master must be reset with the block. A reset in
  the middle of traffic loses the contents of the cache, including dirty
  lines. An R or B that belongs to a transaction issued before the reset is a
  protocol violation by the memory.

Performance targets
-------------------

The figures are the targets of the Chalcocite-L2 requirements, measured in
clock cycles inside the simulation by ``make test``. They assume L1s that
return RSP and SNP credits in the cycle after each message, and a memory with
no backpressure for the miss figures.

.. list-table::
   :header-rows: 1
   :widths: 22 18 45 15

   * - figure
     - target
     - measured from, to
     - make target
   * - unloaded hit
     - 12 cycles
     - ``core_req_valid`` to the first RSP beat, idle bank
     - ``make test``
   * - loaded hit
     - at most 96 cycles
     - same, with eight cores and the I/O port saturating one bank with hits,
       for every core hit and every I/O read. The maximum of each is printed.
     - ``make test``
   * - throughput
     - at least 90%
     - lines delivered on uniform random hits across four banks, against one
       line per bank every two cycles, in a window of 20,000 cycles after a
       ramp of 400. The snooped fraction is printed.
     - ``make test``
   * - miss to AR
     - at most 8 cycles
     - ``core_req_valid`` to ``mem_axi_arvalid`` of that miss
     - ``make test``
   * - R to core data
     - at most 3 cycles
     - first R beat accepted to the first RSP beat, when the fill is
       forwarded
     - ``make test``
   * - streaming reads
     - at least 38.7 reads in flight
     - reads on each AXI master port, dirty and clean streaming misses
     - ``make test``
   * - I/O read stream
     - at least 38.7 reads in flight
     - one-line I/O reads that miss, spread over the banks
     - ``make test``

For the loaded hit, the I/O master saturates the bank as follows.

- It keeps ARVALID asserted whenever it has a read, and keeps as many
  one-line reads open as the port accepts, all to lines of the loaded bank.
- It runs once with its reads spread over several ARIDs and once with every
  read on one ARID.
- An I/O read is measured from the first cycle of its ARVALID, not from its
  handshake, to its first R beat. A read held off by ARREADY therefore
  counts its wait.
- The window is 4000 cycles after a ramp of 400. A core hit counts when its
  first RSP beat falls in the window, and an I/O read counts when its
  ARVALID rises before the window ends and its first R beat comes after the
  window starts. Every core hit and every I/O read in the window must take
  at most 96 cycles.

The requirements size the memory side for 150 ns at 18.4 GB/s per port,
which is 43 lines in flight, and the two streaming figures are checked at
90% of that. Both use a memory that answers every read after 86 cycles with
every ready signal high. A read is in flight from its AR handshake to its
last R beat, and the figure is the mean count over every cycle of a window
of 4000 cycles.

- Streaming misses: every core stores to (dirty) or loads (clean) the lines
  of a region larger than the L2, so every miss evicts a dirty or a clean
  line. The window opens 2000 cycles after the sets have filled, and the
  reads are counted at each AXI master port.
- I/O read stream: the I/O master reads lines no cache holds, one line per
  read, with its reads spread over the four banks and over every ARID. The
  window opens 1000 cycles after the first read is queued, and the reads are
  counted at the I/O port.

An unloaded hit whose predicted way is read early takes 11 cycles. A port
issues one AR per cycle, so when both banks of a port miss in the same cycle
the second AR comes one cycle after the first.
