Chalcocite-L2 architecture
==========================

Chalcocite-L2 is built from four identical banks behind a crossbar. Each bank
owns a quarter of the lines (chosen by the bank hash of the interface
document), keeps their tags, directory entries and data, and runs its own
MSHRs, snoops, evictions and memory traffic. Banks never talk to each other.
A core request is hashed to its bank in the core port adapter, crosses the
crossbar once, and its response comes back the same way. Two AXI masters
carry the misses and evictions of two banks each to memory.

The bank pipeline has a fixed latency and never stalls after issue. Every
resource an operation may need is checked before issue, and an operation that
then finds its line busy parks in the MSHR it reserved and is replayed later.
Nothing loops back to the request queues.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 26 12 14 48

   * - unit
     - module
     - instances
     - job
   * - core port adapter
     - ``cl2_core_adapter``
     - 8
     - credit queues, bank hash, request pool with a head per bank, response
       queue, snoop and response credit counters
   * - crossbar
     - ``cl2_xbar``
     - 1
     - request arbiter per bank over the ten sources, routing of snoops, snoop
       responses, acks and responses
   * - bank
     - ``cl2_bank``
     - 4
     - wires the units below
   * - tag and directory pipeline
     - in the bank
     - 4
     - bank arbiter, tag, directory and pLRU arrays, way predictor, hit and
       miss decision
   * - MSHR file
     - in the bank
     - 4
     - 32 MSHRs, two line-buffer arrays, merging, wait chains, completion
       tracker
   * - snoop engine
     - in the bank
     - 4
     - snoops from sharer vectors, response collection, forwarding of dirty
       data
   * - data array
     - ``cl2_data_array``
     - 4
     - one-line-wide single-ported data SRAM, SECDED per 64 bits
   * - victim and writeback buffer
     - in the bank
     - 4
     - 8 victim entries, two writeback slots per core, address match
   * - AXI master
     - ``cl2_axi_master``
     - 2
     - ID allocation, out-of-order completion, write table, error reporting
   * - I/O port
     - ``cl2_io_port``
     - 1
     - AXI4 slave, bursts split into line operations of request source 8
       (``HAS_IO``)
   * - DECERR responder
     - ``cl2_io_decerr``
     - 1
     - answers the AXI4 slave when ``HAS_IO`` is 0
   * - prefetcher
     - ``cl2_prefetch``
     - 1
     - stride and stream training per core, request source 9
       (``HAS_PREFETCH``)
   * - registers
     - ``cl2_regs``
     - 1
     - APB4 registers, partition masks, error log, counters and the
       maintenance sequencer
   * - top level
     - ``cl2_top``
     - 1
     - reset synchronizer and the units above

The I/O port and the prefetcher present their requests to the crossbar
beside the cores, as sources 8 and 9. The register block drives the
maintenance port of every bank. With ``HAS_IO`` = 0 the DECERR responder
takes the place of the I/O port, and with ``HAS_PREFETCH`` = 0 source 9
never offers a request.

Block diagram
-------------

::

       core ports 0..7 (REQ SNP SRSP RSP ACK)
                    |
     +-----------------------------+
     |   core port adapters (8)    |
     +-----------------------------+
                    |                       +-----------+
     +-----------------------------+  src 8 |  I/O port |---- io_axi
     |          crossbar           |--------|           |
     |                             |        +-----------+
     |                             |  src 9 +------------+
     |                             |--------| prefetcher |
     +-----------------------------+        +------------+
        |        |        |        |               ^ misses
     +------+ +------+ +------+ +------+           |
     |bank 0| |bank 1| |bank 2| |bank 3|-----------+
     +------+ +------+ +------+ +------+
        |        |        |        |  errors, events, maintenance
        |        |        |        +-------------+-----------+
        |        |        |        |             | registers |---- apb, irq
        |        |        |        |             +-----------+
     +---------------+ +---------------+
     | AXI master 0  | | AXI master 1  |
     +---------------+ +---------------+
            |                 |
       mem_axi[0]        mem_axi[1]

     bank:  pipeline --- MSHR file --- snoop engine
               |             |               |
           data array --- victim and writeback buffer

Bank pipeline
-------------

.. list-table::
   :header-rows: 1
   :widths: 8 16 76

   * - cycle
     - place
     - work
   * - 0
     - core port
     - REQ valid with a credit
   * - 1
     - adapter
     - input register, bank hash, request pool (bypassed when empty)
   * - 2
     - crossbar
     - ``bank_req_open`` from registered bank state, arbiter picks the oldest
       eligible head, one-hot grant registered
   * - 3
     - P0
     - payload mux, tag, directory and pLRU address registers, MSHR,
       response slot and tracker reserved, MSHR, victim and tracker match
       starts
   * - 4
     - P1
     - tag, directory and pLRU SRAM access
   * - 5
     - P2
     - rows in the read registers, early read of the predicted way registered
       when the data array is free at P3
   * - 6
     - P3
     - tag compare, miss detected, AR request register loaded, victim chosen,
       data command for the P4 slot registered per sub-bank, hit way's
       directory entry registered
   * - 7
     - P4
     - directory decision, data array macros driven from the command
       registers
   * - 8
     - data
     - data SRAM access
   * - 9
     - data
     - line in the read register
   * - 10
     - data
     - SECDED check and correction
   * - 11
     - data
     - corrected line, critical half on ``bank_rspd``
   * - 12
     - adapter
     - response input register, first beat at the core port through the
       registered-select mux

The second beat leaves the bank in cycle 12 and reaches the core in cycle 13.
Every SRAM returns its data in a read register one cycle after the access, so
a read takes two cycles from the address register. No SRAM address depends on
a compare made in the same cycle, and the data array macros are driven only
from their sub-bank's command registers.

The data command for the P4 slot is therefore decided at P3. A request reads
its hit way, or the victim way when it misses, before P4 has decided whether
it needs the line, and an unused read is dropped. Writes are exact at P3:
installs, snoop responses with data for an MSHR snoop, and a WriteBack from
the owner, whose directory entry is read at P3 with the P4 write of that cycle
applied. The command row, set and way are chosen from the registered kind of
the operation at P3 (a request, a maintenance operation or a possible write),
and the sub-bank row and write-flag registers load every cycle, so only the
enable of a sub-bank waits for the P3 decision.

The way predictor keeps the most recently used way of each set beside the
pLRU bits in the same RAM row, read at P0. At P2 the predicted way's tag is
compared in the row, and when the operation at P3 can use no array slot and
the response port is free the early read is registered for P3. A confirmed
prediction puts the first beat at the core in cycle 11. The fixed read at P4
is still reserved, so a wrong prediction costs nothing.

Arbitration
-----------

The data array is one line wide and single ported, and a read leaves the bank
as two beats over two cycles. The bank arbiter therefore opens a read window
every other cycle. The cycles between are non-read cycles.

- In a read window it issues an operation that sends data: a new request, a
  replay, or an MSHR completion sending from its line buffer. While MSHR
  reads wait, a window is closed to requests after three request grants
  (``TURN_LIMIT``) and goes to an MSHR read, so MSHR reads get at most one
  window in four while requests wait. They also take any window that no
  request uses.
- The due rule only chooses which MSHR entry takes an MSHR read window. An
  entry that wants a replay or send and has its response slot counts the
  reads that enter P0 ahead of it, requests and other MSHR reads alike.
  After three (``WAIT_LIMIT``) it is due. Due entries are picked in
  rotation ahead of entries that are not due, and a due entry never closes
  a window to requests. The age clears only when the entry's read enters P0
  and is not dropped for a request.
- The read pointer moves only when an MSHR read enters P0 and is kept. A
  pick made in a window that a request then takes is dropped and leaves the
  pointer where it was.
- No read window opens while the directory repair queue holds an entry
  (see Directory repair after ECC_ERR).
- In a non-read cycle it issues a directory repair first. Other non-read
  work follows: SRSP messages and MSHR installs, then prefetches. While
  both SRSP messages and installs wait, installs get exactly one of every
  four non-read cycles that no repair takes, in rotation, and SRSP messages
  the other three.
- One cycle in every 32 (``CL2_MAINT_PERIOD``) is a maintenance slot for
  maintenance, flush and scrub operations. A waiting operation is also
  taken in an idle read window, which no MSHR work or non-read work wants,
  when the last window opened to requests went unused. A request or a
  maintenance operation at P0 ends the idle state. Requests that keep the
  windows busy therefore lose only the maintenance slot, and a flush of a
  quiet bank still leaves every other window to the crossbar. The arbiter
  decides from the offer and the free MSHR count of the cycle before, so an
  offer waits at least one cycle.
- A core AMO sends its AmoResult on the data port six cycles after its P4,
  where a read issued two cycles later sends its first beat, so no read is
  issued two or three cycles after an AMO. The cycle right after it may
  take a non-read operation and the next stays empty, because two non-read
  operations in a row would read the line buffers in the same cycle. I/O
  writes and merges, scrubs and other maintenance operations write their
  result into line buffer B six cycles after P4 and send nothing on the
  data port. A snooping hit writes its capture five cycles after its P4,
  so these operations need no gap.
- A read window that no source is eligible for and no MSHR wants goes to an
  SRSP message or an install, even right behind a non-read operation, but
  an install never goes right behind an install.

At most three requests go between two MSHR reads while MSHR reads wait,
so an MSHR read waits at most 4(*k* + 1) read windows, where *k* is the
number of MSHR reads picked ahead of it. We bound *k* for an entry that
keeps its slot:

- Before the entry is due, at most three reads pass it, so at most three
  MSHR reads go ahead of it.
- Once it is due, only due entries are picked, in rotation, and the pointer
  moves only on a kept read. Each of the other 31 entries is therefore
  picked at most once before it.

So *k* is at most 3 + 31 = 34. Counted exactly, the entry waits at most
3 + 31 + 3 x 32 + 1 = 131 read windows including its own, of which at most
3 + 3 x 32 = 99 go to requests. Both depend only on the bank's own MSHR
work and never on how many requests the sources offer. Maintenance slots
and repairs come on top, as for requests. An entry that loses its slot
waits for its destination's earlier answers (see Response slots) and then
starts again.

For example, when entries A, B and C are due together and requests keep
waiting, the windows go to up to three requests, A, three requests, B,
three requests and C. C waits 12 windows, which is 4(*k* + 1) with
*k* = 2.

``cl2_mshr_wait_chk`` checks in every top-level test that at
most 99 requests and 130 reads pass an entry while it keeps its slot.

A read normally sends its first beat 8 cycles after P0, and the early read
of the predicted way 7 cycles after. The early read is started at P2 only
when P4 holds no request or send and the response port is free in both
cycles its beats would use (``rsp_early_ok``). A read two cycles ahead is
at P4 in that cycle, and if it missed its predicted way its beats come 8
and 9 cycles after its own P0, one of which an early read behind it would
also use. The P4 condition keeps the two apart, so first beats on
``bank_rspd`` are always at least two cycles apart.

The repair queue holds four entries and cannot overflow:

- A read reaches its first beat 7 or 8 cycles after P0, and first beats are
  at least two cycles apart, so at most four reads are in flight behind the
  read whose grant makes the first push.
- From the cycle after that push no read enters P0, and the repair is taken
  in every cycle that no tag write of an install and no AMO gap blocks.
  Installs and AMOs issued before the push block at most three of the
  first four cycles, so a repair leaves by the fourth and one leaves in
  every cycle after it.
- At most two more pushes come before that, so the queue holds at most three
  entries.

``bank_arb.sby`` checks that a push never meets a full queue without a
repair leaving, with every read allowed to come back uncorrectable. The
last read in flight pushes 9 cycles after the first push and leaves one
cycle later, so uncorrectable grants close the read windows for up to 10
cycles. The loaded-hit budget assumes none.

The writeback slots offer no message in a cycle whose P0 is empty right
behind a request. Such a cycle follows a non-read cycle that nothing used,
and a message offered then would take the read window. Held for one cycle,
it goes in the non-read cycle behind the next request, or in the next cycle
when no request comes. Without the hold, a message that arrives one cycle
late costs a read window, which is 7% of the bandwidth of a bank where
every grant is followed by an Evict or a WriteBack. The hold is decided
from the registered request flag and the arbiter's pick only. The crossbar
never grants in the cycle after a request at P0, so that cycle's P0 holds
no request, and the request input stays off the window decision and the
slot counters.

A new request is eligible when the bank has a free MSHR, a response slot for
its destination and, for a core, a free completion-tracker entry. Eligibility
(``bank_src_ok``) is registered, and an MSHR freed at P3 counts from the next
cycle. The crossbar registers its one-hot grant at the end of cycle 2 and the
payload is muxed in P0.

The I/O port is not eligible at a bank while it holds 16 or more of the
bank's MSHRs (``IO_MSHR_LIMIT``). The count is taken from the MSHR valid and
source bits and registered, so it lags by two cycles and one more grant can
be on its way. The port therefore holds at most 18 of the 32 entries, and at
least 14 stay for the cores and the prefetcher. Without the limit the port's
32 open read lines per bank could fill every MSHR, and a core hit would not
be eligible until a miss retired.

Each core holds three REQ credits. The crossbar arbiter is oldest first with
a guaranteed slot per source, so every source is granted once per rotation
when all are waiting.

Response slots
~~~~~~~~~~~~~~

Each bank holds three response slots in every core's response queue and two
in the I/O port's, and two WbAck slots in every core's queue. A response slot
takes any message. A WbAck slot takes only a WbAck, which has no data, so the adapter
keeps just its transaction ID. The bank reserves a slot before it issues an
operation that answers:

- A request reserves a response slot at P0 because it may hit.
- A request that misses or needs a snoop gives its slot back at P4. Its
  completion, or its forwarded fill, reserves a response slot again when it
  is issued.
- A WriteBack or Evict reserves a WbAck slot of its core when it is issued.
  One whose WbAck is held for the core's snoop response gives the slot back
  at P4. While a WbAck of the core is held, every SRSP message of that core
  reserves a WbAck slot when it is issued, so the snoop response that
  releases the held WbAck brings its own.
- An SRSP message retried at P3 gives its WbAck slot back at P4.

The adapter frees the two kinds with separate pulses (``adp_rsp_free`` and
``adp_wback_free``). When a bank has a message waiting in each kind, they
leave in turn. A WbAck can therefore overtake a grant of the same bank. This
is harmless because the core has at most one transaction per line, so no
message in the queue names the line of the WbAck.

The slots cannot deadlock:

- A response slot is only held by an operation that answers within a fixed
  time, and a WbAck slot only by an SRSP message in the pipeline or by a
  WbAck on its way to the core.
- The response queue drains both kinds under the core's RSP credits, which
  the L1 returns without waiting for anything, and it alternates between
  them, so neither kind waits for the other.
- An SRSP message therefore waits only for WbAcks of its own core that are
  already on their way. The writeback slots and the SRSP FIFO always drain,
  every snoop response reaches its bank, and every snooping request and
  completion can go ahead.

An eligible destination keeps one slot promised to its next request, so
an MSHR read of that destination needs two free slots. A destination with
an MSHR that wants a replay or send and finds too few slots is therefore
held out of new requests (``read_hold_q``) until none of its MSHRs wants a
read. The entry then needs only one slot, which the destination's earlier
answers free within their fixed time, and no new request can take it.
Without the hold an I/O write parked for snoops waited up to about 950
cycles for its replay at ``top.loaded_hit_io_write``, because the port has
two slots and its stream of writes kept one promised. The hold is decided
from registered state and the MSHR want bits, so ``xbar_req_valid`` stays
off ``bank_src_ok``, ``bank_req_open`` and the slot counters.

The second rule keeps a miss from holding a response slot of its core for
the whole memory latency, where that core's hits need it. WbAcks have slots
of their own so that a core's WriteBacks never wait behind its hits and
fills, and its hits and fills never find the response slots taken by WbAcks.

Eligibility is registered, so a core flagged eligible keeps one slot free
for a request that may reach P0 in the next cycle. A fill forward, which
reserves its slot at the first R beat, therefore needs a second free slot
whenever its core is eligible. The third slot is there for that case. With
two slots a forward would fail whenever the core had a message on its way,
and the fill would take an install and a send from the line buffer.

The crossbar's grant reaches the bank late in P0, so the slot logic uses it
only as a last select:

- The arbiter answers the forward check per MSHR entry three times: for no
  request at P0, for a request of the entry's destination (two free slots
  needed) and for a request of another source (one free slot needed). The R
  beat's entry picks its three answers, and the grant selects one of them.
- The counters compute the next free count and its compares with and
  without the request at P0, and the request selects between them.

Both give the same results as a check made after the grant.

Hazards
-------

- **Directory forwarding.** The directory row written by an operation is
  forwarded to every younger operation of the same set that has not yet
  reached P4.
- **Set interlock.** An operation that writes the tag array or the data
  array blocks issue of younger operations to the same set until its write is
  done.
- **Tag write slot.** A tag write takes the tag array for one cycle, and no
  operation is issued in that cycle.
- **Victim in flight.** P4 compares the set and hit way of every hit with
  every victim chosen and not yet retired, including victims chosen by the two
  operations ahead of it. A match turns the hit into a miss that waits behind
  that eviction.
- **Snooping hits.** A request whose P4 decision is a snoop still reads the
  line, into its MSHR line buffer, and later completes from there.

Replacement and wake-ups
------------------------

Each set has a 15-bit tree pLRU. A miss chooses its victim in its first pass,
walking the tree over the ways allowed by the requester's partition mask and
not pinned by an MSHR or victim entry. A zero mask means all ways. If no way
qualifies, the MSHR waits on the set.

Every waiting MSHR of a set is woken whenever a pin on a way of that set is
released and on any partition mask write. A pin is released by an install, a
fill error, the completion of an upgrade or snoop, and the retirement of a
victim entry. Woken MSHRs replay oldest first, and one that still finds no way
waits again.

MSHRs, tracker, victims and writeback slots
-------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - structure
     - per bank
     - contents and lifetime
   * - MSHR
     - 32
     - line, way, requesters, copy of the directory entry, wait-chain link,
       line-buffer select bit. Allocated at P0, freed at retirement.
   * - completion tracker
     - 32
     - (line, core) from the grant until its CompAck, reserved at P0. The
       index is the completion tag's tracker field. A full tracker makes
       core requests ineligible.
   * - victim entry
     - 8
     - line, pending back-invalidations, data if dirty. Freed after its last
       W beat, or after the back-invalidation when clean.
   * - writeback slot
     - 16
     - two per core, used in turn, each one SRSP message with its data. A
       core's messages are decided in arrival order.
   * - response slot
     - 3 per core, 2 for the I/O port
     - reserved as described under Response slots
   * - WbAck slot
     - 2 per core
     - reserved as described under Response slots

Only one MSHR per line is active. Later requests for the line merge or wait in
its chain, as the interface document sets out. The snoop tag index names the
snooping entry: 0 to 31 an MSHR, 32 to 39 a victim entry. The snoop engine
holds a snoop while a tracker entry matches its line and core.

An MSHR records a fill error when any R beat of its fill has ``axm_r_err``,
and records DECERR as well when such a beat also has ``axm_r_dec``. The
pipeline reads both with the entry at P0 (``mshr_rd_fill_err`` and
``mshr_rd_fill_dec``), so an I/O read can answer DECERR rather than SLVERR.

The ``MSHRS`` parameter of ``cl2_mshr`` (default 32, at most 32) sets the
number of entries that exist, for smaller formal builds. The free-entry
search and count cover only those entries. The ports keep their full width
and read zero for the others, and MSHR numbers stay 5 bits.

Storage
~~~~~~~

The line data of the victim buffer and the writeback slots and the snoop
table are held in ``cl2_ram_1r1w`` arrays. Fields that are compared against
every entry each cycle, or read at P0 in the cycle after the arbiter picks
the entry, stay in flops.

.. list-table::
   :header-rows: 1
   :widths: 20 34 46

   * - unit
     - RAM
     - read
   * - writeback slots
     - 2 x 16 x 256 bits, one array per half line
     - issued at P2, data in the read registers at P4
   * - victim buffer
     - 2 x 8 x (512 + 64) bits, array copy and L1 copy
     - install of a taken line at P1, registered for P4 after correction.
       The writeback engine reads in any other cycle, up to two lines ahead
       of the W channel.
   * - snoop engine
     - 40 x (1 + 38) bits, opcode and line
     - issued when the entry is picked, data two cycles later

The message fields of the writeback slots (opcode, line, snoop tag and
transaction ID) are kept per core as the head slot's and the other slot's,
so the read at P0 is a core select by the arbiter's pick register. When the
head message leaves at P4, the other slot's fields become the head's. No
beat lands in a head slot that is in the pipeline.

The line of an SRSP message is read at P2 because the RAM read takes two
cycles. The pipeline carries the slot number only from P3 on, so
``cl2_wbslot`` tracks the slot of P1 and P2 from the arbiter pick. A slot
whose message is in the pipeline takes no beats, so the line cannot change
during the read. ``wb_p4_data`` is valid at P4.

A capture of an array read and an L1 update of another victim entry can fall
in the same cycle, so the array copy and the L1 copy of a line have a RAM
each, and ``newer_q`` selects the copy when the read is issued. No L1 data
may arrive for an entry once its writeback has started or its data has been
handed to a miss. Both copies hold SECDED check bits per 64-bit word in the
data array's layout. A single-bit error is corrected on the read, and an
uncorrectable word is passed on as read. The decoders' flags and syndromes
come late in the read cycle, so they are registered per word, and the next
cycle forms the line's event (uncorrectable ahead of corrected, syndrome of
the lowest failing word) for error port 3. An uncorrectable word in the entry
of a maintenance operation also gives that operation ECC_ERR.

The install of a taken line reads the entry at P1 from its own copy of the
victim number read at P0, so ``vic_take_data`` is registered in time for
the array write at P4. The decoders' double-error flags of that read are
registered beside it as ``vic_take_poison``, which is nonzero only in the P4
cycle of the install, and the array stores those words poisoned (see Data
array). The writeback engine overlaps three entries: it sends the AW of one as soon
as it chooses it, reads the line of the next when no install takes the read
port, and sends the W beats of a third from one of two line registers.
Entries wait for W in AW order. The first W beat of an entry comes at least
three cycles after it is chosen, and a bank can write a line every two
cycles.

The snoop engine checks the tracker hold and decides the send when the
opcode and line arrive from the table RAM, two cycles after the pick, so a
snoop leaves the bank three cycles after its entry becomes eligible. The
pick is the first eligible entry after the last one picked, or else the
first eligible entry. The cores' ready inputs arrive late in the cycle, so
each core's own first entry in that order, and which of any two cores'
firsts comes earlier, are found from flops. A core's own entries ignore
whether it is busy, and ready and busy only choose the earliest first among
the cores that are ready and not busy. The last pick is kept as a mask of
the entries after it, and each core's first entry after the pick and its
first entry overall are found side by side, so no index compare lies on the
path from the flops to the pick. The pending and outstanding core
masks stay in flops because every entry is searched each cycle. A candidate
whose entry is set up again while its old line is being read is dropped.

The MSHR tables stay in flops. Line, way, source, opcode, critical half and
the numbers of the awaited victim entry and predecessor are compared against
every entry each cycle. Transaction ID, tracker, directory copy, maintenance
fields and the joined-requester table are read from ``arb_pick_mshr`` at
P0, which is known one cycle before P0. A RAM would need the index two cycles
before P0 and return the fields at P1, so these fields can move only when the
pipeline takes them at P1 or later.

The request fields are written into the lowest free entry in every cycle that
has one, whether or not P0 allocates it, so the write enable does not wait for
the allocation decision. A free entry holds nothing that is read.

The source is also stored decoded, one bit per requester, and an entry that
answers joined readers registers its lowest joined core and a joined flag
from the next state of the join table and of its first-grant flag. The
arbiter's response-slot checks therefore read each entry's current requester
from flops, and no priority encoder of the join table lies in front of them.

The victim choice at P3 does not decode the table. The ways pinned by MSHRs of
the set are gathered at P2 from the set match and registered, together with
the way that the operation at P4 in that cycle may pin. At P3 only the way of
the operation then at P4 is added. A pin released in those two cycles still
counts, and the exact pins at P4 send such a request back to replay rather
than to wait.

The tag compare at P3 uses the row with an install at P4 forwarded, which
comes from registers. A tag that a maintenance operation at P4 clears in the
same cycle is decided late, so it only masks its way in the hit and
invalid vectors after the compare. A by-way operation at P3 takes its line
from the same row. No maintenance operation is at P4 in that cycle,
because read operations enter P0 at least two cycles apart.

The P4 pins are registered at P3. Between P3 and P4 only the MSHR of the
operation at P4 can gain, move or lose a pin, so the other entries of the set
are gathered at P3 and that entry is added from its own update. The result
equals the table of the next cycle. A request's line is compared against the
MSHRs at P2 and registered, so the AR launch at P3 reads one flop. An MSHR
allocated after that belongs to a younger operation. An entry relinked at P4
in the P2 cycle is compared with its new line, and a by-way operation, whose
line is known only at P3, is compared at P3.

The fill forward asks the arbiter for a response slot per entry. The arbiter
answers with three vectors over the MSHRs (see Response slots), the R beat's
entry selects from them, and the crossbar grant picks the answer.

Line buffers
~~~~~~~~~~~~

Each bank has two line-buffer arrays of 64 rows of 256 bits, one row per MSHR
and beat, each with one read and one write port.

- The fill array is written only by R beats.
- The merge array is written by data-array reads and SRSP data.

R beats arrive in cycles the bank does not choose, so they get an array of
their own. The merge array is written only by operations that the bank arbiter
issued, in cycles fixed by their issue cycle. A snooping hit's line is written
five cycles after its P4, whether it came from the early read or the P4 read,
and a merge result six cycles after the P4 of its operation. Reads are never
issued in adjacent cycles, so these writes never meet. An SRSP message with
data writes at its P4. A capture due in that cycle waits one cycle in a line
register, where no merge result or other capture can meet it. A message is
retried when its P4 falls on a capture's read result, on the cycle a capture
may wait into, or on a merge result. A bit per MSHR names the array that holds
its current line, and completions and installs read that array. WriteBack and
snoop data are full lines, so no byte merge is needed.

Memory side
-----------

Each AXI master serves two banks. Reads are WRAP bursts of two beats that
start at the critical half. The ID of a read is its bank within the port
(bit 5) and its MSHR (bits 4:0), so an R beat is routed from its ID alone.
An MSHR has at most one fill outstanding, which keeps the IDs unique. A
64-entry table keeps the critical half of each read. ARVALID, ARID and
ARADDR come from a two-entry output queue, which is loaded from the two
banks' requests through a 2:1 mux. R and B are registered at the port and
used only from those registers, and AWREADY, WREADY and ARREADY only shift
their channel's output queue. No AXI output depends on an AXI input within
the cycle. RREADY and BREADY are held high, because every read owns a line
buffer.

Writes come from victim entries. The write table keeps one entry per write ID
with the line address until the B, so a victim entry frees its data at the
last W beat. An AR or AW whose line matches the table waits for that B. A B
with SLVERR or DECERR is reported to the registers (``axm_err_*``).

The write table also tells the maintenance sequencer when memory is current.
Each bank has a write fence in the master. The sequencer opens it when an
operation or flush starts, with a scope given as a line address and a mask
of the address bits that must match (all bits for a line, the set field for
a set, none for every write of the bank). It closes the fence once the bank
has finished. The master records the bank's table entries that match the
scope, clears each one at its B, and answers done once none is left,
together with an error flag. Victim entries still retire at the last W beat,
because holding them until the B would slow the turnover of a dirty stream.

A fill is forwarded to the core straight from the R beats when the MSHR holds
its way, a response slot is free, the second beat arrives in the cycle after
the first and both are OKAY. Otherwise the core is answered from the line
buffer at install.

RAMs
----

.. list-table::
   :header-rows: 1
   :widths: 24 44 32

   * - array
     - per bank at full size
     - port type
   * - data
     - 8192 x (512 + 64) bits, 4 sub-banks of 4 ways
     - single port (``cl2_ram_sp``)
   * - tag
     - 512 x 16 x (27 + 1) bits
     - single port (``cl2_ram_sp``)
   * - directory
     - 512 x 16 x 13 bits
     - one read, one write (``cl2_ram_1r1w``)
   * - pLRU and MRU way
     - 512 x (15 + 4) bits
     - one read, one write (``cl2_ram_1r1w``)
   * - fill line buffer
     - 64 x 256 bits
     - one read, one write (``cl2_ram_1r1w``)
   * - merge line buffer
     - 2 x 32 x 256 bits, written a line at a time
     - one read, one write each (``cl2_ram_1r1w``)

The core port adapters keep their line data in RAMs too.

.. list-table::
   :header-rows: 1
   :widths: 24 44 32

   * - array
     - per core port
     - port type
   * - response queue line data
     - one per bank, 6 x 256 bits (three slots, two beats)
     - one read, one write (``cl2_ram_1r1w``)
   * - SRSP FIFO line data
     - one per beat, 2 x 256 bits (one row per message)
     - one read, one write (``cl2_ram_1r1w``)

The victim buffer, the writeback slots and the snoop engine have arrays of
their own, listed under Storage. Queues and the other tables are flops. The initialization
zeroes the pLRU row with its MRU way, which is only a hint. With ``HAS_ECC`` = 0 the data
array is 512 bits wide. The layout flow maps the large arrays to ASAP7 fakeram
and fakeregfile macros.

Unit interfaces
---------------

Signals carry the prefix of the unit that drives them. Vectors over cores,
banks or sources are flattened with field *i* at ``sig[i*W +: W]``.

Core port adapter and crossbar
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The adapter registers the core inputs in cycle 1, hashes the bank and keeps a
three-entry request pool. For every bank it presents the oldest pool entry for
that bank, with its own copy of the fields.

.. list-table::
   :header-rows: 1
   :widths: 34 12 54

   * - signal
     - width
     - meaning
   * - ``adp_req_valid``
     - BANKS
     - head for bank *b* valid (registered)
   * - ``adp_req_opcode``, ``_addr``, ``_txn``, ``_amo_op``, ``_amo_size``,
       ``_amo_data``
     - per bank
     - head fields for bank *b*
   * - ``xbar_req_grant``
     - BANKS
     - registered one-hot grant from bank *b*'s arbiter, seen in cycle 3.
       The adapter removes the entry and returns the REQ credit.
   * - ``adp_rsp_free``
     - BANKS
     - pulse when a response slot of bank *b* empties
   * - ``adp_wback_free``
     - BANKS
     - pulse when a WbAck slot of bank *b* empties
   * - ``adp_snp_ready``
     - BANKS
     - registered, the snoop slot for bank *b* is empty
   * - ``adp_srsp_valid``, ``_bank``, ``_last``
     - 1, 2, 1
     - registered SRSP FIFO head, its bank and whether the next beat is the
       last
   * - ``xbar_srsp_take``
     - 1
     - registered, takes one beat of the head and pops it after the last

The per-bank head updates in cycle 4, so one bank never grants a source in two
consecutive cycles. At the crossbar ``xbar_req_grant``, ``xbar_rspd_valid``
and ``xbar_rspc_valid`` are vectors over nine sources with the field of
source *s* and bank *b* at bit *s* x BANKS + *b*, so the I/O port takes
field 8. The response queue holds three message slots and two WbAck slots
per bank and drains one beat per cycle under the core's RSP credits. A
WbAck from the control port goes to the WbAck slots, every other message to
the message slots, and a bank with a message waiting in each kind is served
from them in turn. A WbAck starts from its slot, at the earliest in the
cycle after it arrives. A beat offered in
cycle *N* reaches the core port in cycle *N*\ +1 when the queue is empty and a
credit is held. A returned RSP credit can start a message in the cycle after
its pulse, straight from the input register, without waiting for the credit
counter. Snoop slots drain round-robin under SNP credits, and a
snoop waiting in its slot is sent before any other bank has two snoops sent.
SRSP is one FIFO of two messages, and its head goes to its bank (by address
for WriteBack and Evict, by the tag's bank field for snoop responses) when
that bank's writeback slot for the core is free. CompAcks are routed by the
tag's bank field and always taken.

A bank has at most one snoop outstanding to a core, from the snoop engine's
send until the core's response reaches the bank. The SRSP FIFO therefore
keeps one tag per bank for the snoop that is outstanding at the core port.
The tag is recorded in the cycle after the snoop leaves on SNP, when a
response sent in the same cycle reaches the input register, and is cleared
by the answer. A snoop response whose tag is not the recorded one, such as
one the core sent before the snoop reached it or a second answer, is taken
whole and dropped at the FIFO head with its credit returned. So is any
message routed by a tag to a bank that is not built. The FIFO also keeps the
snooped line beside each tag and stores it as the address of the answer, so
a bank sees only answers to snoops that had reached the core's port, each
with the line of its snoop.

Every bank beat is registered as it enters the response queue. The queue
chooses in cycle *N* which beat the core gets in cycle *N*\ +1 and registers
only that choice, so the core port is driven from the input registers, or
from a RAM read register for a message that had to wait, through one mux
with registered selects. Each bank has its own RAM of six rows (three slots,
two beats) for the line data, and the slot headers stay in flops. A waiting
data message can start once beat 0 is in its RAM's read register, which is
read two cycles ahead, so a message that misses its first cycle starts two
cycles later at the earliest.

The SRSP FIFO keeps the header of each message in flops and the line data in
two RAMs, one per beat with a row per message. Beats are written from the
core port a cycle ahead of the registered beat. Both RAMs read the message
that is head in the next cycle, so a head is readable in the first cycle it
is offered.

Crossbar and bank
~~~~~~~~~~~~~~~~~

Sources 0 to 7 are the cores, 8 the I/O port and 9 the prefetcher.

.. list-table::
   :header-rows: 1
   :widths: 34 10 12 44

   * - signal
     - at bank
     - width
     - meaning
   * - ``bank_req_open``
     - out
     - 1
     - from registered bank state in cycle 2, the next cycle is a request
       slot unless a granted request is at P0 now (see below)
   * - ``bank_src_ok``
     - out
     - 10
     - registered, the source has a response slot, a free MSHR and (cores) a
       tracker entry
   * - ``xbar_req_valid``
     - in
     - 1
     - P0, a granted request (only after ``bank_req_open``)
   * - ``xbar_req_src``
     - in
     - 4
     - source
   * - ``xbar_req_opcode``, ``_addr``, ``_txn``
     - in
     - 3, 44, 6
     - request fields, opcode ``CL2_BOP_*``
   * - ``xbar_req_amo_op``, ``_amo_size``, ``_amo_data``
     - in
     - 4, 1, 64
     - AMO fields, zero for sources 8 and 9
   * - ``xbar_req_wdata``, ``_wstrb``
     - in
     - 512, 64
     - line data and byte strobes of an I/O write, stored with the
       operation at P0, zero for other sources
   * - ``bank_rspd_valid``, ``_dest``, ``_opcode``, ``_status``, ``_txn``,
       ``_ctag``, ``_half``, ``_last``, ``_data``
     - out
     - 1, 4, 3, 2, 6, 7, 1, 1, 256
     - response data port, one beat per cycle, destination 0 to 8
   * - ``bank_rspc_valid``, ``_dest``, ``_opcode``, ``_status``, ``_txn``,
       ``_ctag``
     - out
     - 1, 4, 3, 2, 6, 7
     - response control port (UpgradeAck, WbAck, ``CL2_RSP_IO_DONE``), one message per
       cycle, destination 0 to 8
   * - ``xbar_rsp_free``
     - in
     - 10
     - pulse when a response slot of that destination is freed, never for 9
   * - ``xbar_wback_free``
     - in
     - 8
     - pulse when a WbAck slot of that core is freed
   * - ``bank_snp_valid``, ``_core``, ``_opcode``, ``_addr``, ``_stag``
     - out
     - 1, 3, 1, 38, 8
     - snoop, sent when ``xbar_snp_ready`` of its core is high
   * - ``xbar_snp_ready``
     - in
     - 8
     - registered, the core's snoop slot for this bank is empty
   * - ``bank_srsp_ready``
     - out
     - 8
     - registered, one of the core's two writeback slots is free
   * - ``xbar_srsp_valid``, ``_core``, ``_opcode``, ``_addr``, ``_stag``,
       ``_txn``, ``_last``, ``_data``
     - in
     - 1, 3, 3, 38, 8, 6, 1, 256
     - one SRSP message at a time, two-beat messages on consecutive cycles,
       never refused
   * - ``xbar_ack_valid``, ``xbar_ack_tracker``
     - in
     - 8, 8 x 5
     - CompAcks, always taken
   * - ``bank_miss_valid``, ``_core``, ``_line``
     - out
     - 1, 3, 38
     - registered, a core request that missed the tags at its first P4 (not
       on replays), or the first core hit on a line installed by a prefetch.
       Prefetch and I/O operations are not reported.
   * - ``bank_mshr_used``
     - out
     - 6
     - registered, MSHRs in use

The P0 fields come from a mux driven by the registered grant. A core's REQ
opcode is zero-extended to ``CL2_BOP_W``, and the I/O port and the
prefetcher send ``CL2_BOP_*`` codes of their own. A prefetch carries the
core that trained it in ``xbar_req_txn[2:0]``, with the upper bits zero.

Each bank has its own request arbiter (``cl2_req_arb``), which registers a
one-hot grant in the cycle after ``bank_req_open``. Sources 0 to 8 are served
in rotations by age, as the interface document requires. Core heads are
ordered by the cycle their pool entries were allocated. An I/O head is as old
as the cycle it comes on view, and a core entry allocated in that same cycle
counts as older. One flop per bank, core and pool entry records whether the
entry arrived before the bank's current I/O head.

The I/O port is served once per rotation like a core, and its own hold on
ARREADY keeps at most two of its reads waiting for a bank (see I/O port), so
an I/O read that the master keeps valid waits for about three rotations.

The arbiter keeps one served flag per source. A rotation ends in any cycle in
which no eligible head of sources 0 to 8 is unserved, whether or not a grant
is made in that cycle. The flags are therefore clear after an idle spell, and
a core that was served just before it competes by age alone when the next
burst arrives.

Source 9 is the arbiter's fill source. A prefetch is granted only when the
bank opens a slot and none of sources 0 to 8 has an eligible head, and it
leaves the rotation as it was. We do this so that prefetches can never push
a hit past the loaded-hit target (96 cycles, see Performance targets in the
interface document). A waiting request of sources 0 to 8 is never held back
by a prefetch, so it waits for at most two rotations of the other eight
sources, 16 grants. The prefetcher loses little by waiting, because a full
prefetch queue holds back new lines for at most ``CL2_PF_STALL`` cycles
before it drops them.

The grant is taken from flops. ``bank_src_ok`` and the heads are registered
at their sources, so the only path from a bank's state to the grant flops is
the arbiter itself, with ``bank_req_open`` at its last gate.

``bank_req_open`` does not look at ``xbar_req_valid``. It is computed as if
P0 held no request, and the crossbar drops it in the cycle in which its own
grant of the cycle before is at P0, so requests still reach a bank at least
two cycles apart. We do this to keep every bank output off the bank's
inputs in the same cycle. The bank still uses ``xbar_req_valid`` for its own
picks, which are registered.

Every bank picks among the cores' SRSP heads round-robin. A core whose head
is offered while the bank's writeback slot for it is free is taken before
the bank takes two messages from any other core.

The SRSP handshake is registered at every step:

- In cycle *A* the crossbar's SRSP arbiter of a bank picks from the
  adapters' registered heads and the bank's registered ``bank_srsp_ready``
  levels, and registers the take.
- In cycle *A*\ +1 ``xbar_srsp_take`` pops the adapter's FIFO (for the last
  beat) and returns its SRSP credit, while the beat is muxed into the
  crossbar's output register.
- In cycle *A*\ +2 the bank sees ``xbar_srsp_valid``. Beat 1 of a data
  message follows in *A*\ +3.

``bank_srsp_ready`` counts a message from cycle *A*\ +3, so the crossbar
holds a core back from that bank in *A*\ +1 and *A*\ +2 only, and does not
offer a core whose FIFO is being read in the same cycle. A bank
still takes every message it is sent into its writeback slot without an
MSHR, so a snoop response or voluntary writeback is never refused.

Bank and AXI master
~~~~~~~~~~~~~~~~~~~

At the AXI master every signal is a vector over the banks it serves.

.. list-table::
   :header-rows: 1
   :widths: 24 10 10 56

   * - signal
     - at bank
     - width
     - meaning
   * - ``bank_ar_valid``
     - out
     - 1
     - fill read request, valid and ready
   * - ``bank_ar_line``, ``bank_ar_half``, ``bank_ar_mshr``
     - out
     - 38, 1, 5
     - line address, critical half, MSHR index
   * - ``axm_ar_ready``
     - in
     - 1
     - registered, low while the bank's two-entry AR queue in the master is
       full
   * - ``axm_r_valid``
     - in
     - 1
     - registered R beat, driven only to the bank that owns the ID
   * - ``axm_r_mshr``, ``axm_r_half``, ``axm_r_last``, ``axm_r_err``,
       ``axm_r_dec``, ``axm_r_data``
     - in
     - 5, 1, 1, 1, 1, 256
     - MSHR from the ID, half of this beat, last beat, SLVERR or DECERR,
       DECERR alone, data
   * - ``bank_aw_valid``, ``bank_aw_line``
     - out
     - 1, 38
     - victim write, valid and ready
   * - ``axm_aw_ready``
     - in
     - 1
     - low while the line matches the write table
   * - ``bank_w_valid``, ``bank_w_data``, ``bank_w_last``
     - out
     - 1, 256, 1
     - half 0 then half 1, after the AW handshake
   * - ``axm_w_ready``
     - in
     - 1
     - W ready

A miss found in P3 (cycle 6) sets ``bank_ar_valid`` from a register in
cycle 7. The master keeps two AR entries per bank. Each entry records at
capture the write IDs whose table entry matches its line and waits for their
B responses, seen a cycle after the B handshake. An entry whose wait set is
empty is eligible, and a request that arrives at an empty queue with nothing
to wait for is eligible in its arrival cycle. While the head waits, the tail
is eligible once its own wait set is empty. A tail of the head's line waits
on the same writes, so ARs of one line still leave in order. The output queue takes one
eligible request per cycle, round-robin between the banks, while it holds at
most one entry, and writes the critical half into the table at the same
time. A single miss therefore shows ARVALID in cycle 8. When both banks of a
port miss in the same cycle the second AR follows in cycle 9, one cycle past
the 8-cycle target, because the port issues one AR per cycle.

An R beat on the port in cycle 0 is in the R input register in cycle 1 and
drives ``axm_r_*`` from there, a forwarded fill drives ``bank_rspd`` in
cycle 2 and the beat reaches the core port in cycle 3 from the response
input register. ``axm_r_dec`` is valid with ``axm_r_err`` and is set when
RRESP was DECERR.

The W queue holds three beats and gives ``axm_w_ready`` only when a beat
fits even if none leaves, which keeps one beat per cycle. The AW queue holds
two entries under the same rule. A B with SLVERR or DECERR reaches
``axm_err_valid`` two cycles after its handshake.

``cl2_axi_master`` has the parameters ``NBANK`` (1 or 2) and ``BANK_BASE``,
the bank side above as vectors over ``NBANK``, the memory side as
``m_axi_*`` with the widths of the interface document, and the error report
``axm_err_valid`` (1), ``axm_err_line`` (38) and ``axm_err_bank`` (2) for a B
with SLVERR or DECERR.

The fence ports connect the master to the maintenance sequencer through
``cl2_regs`` and ``cl2_top``. Bank *b* of the block uses bit *b* - ``BANK_BASE``
of its port's master. The scope is shared by the banks of a port and is
taken with each open.

.. list-table::
   :header-rows: 1
   :widths: 24 10 10 56

   * - signal
     - at master
     - width
     - meaning
   * - ``mnt_fence_open``
     - in
     - ``NBANK``
     - pulse, opens the bank's fence and takes the scope
   * - ``mnt_fence_line``, ``mnt_fence_mask``
     - in
     - 38, 38
     - scope, a write matches when its line equals ``mnt_fence_line`` in
       every bit set in ``mnt_fence_mask``
   * - ``mnt_fence_close``
     - in
     - ``NBANK``
     - pulse, the bank has finished, record its matching writes
   * - ``axm_fence_done``, ``axm_fence_err``
     - out
     - ``NBANK``, ``NBANK``
     - pulse, every recorded write has its B, and the error flag with it

The requests are registered on entry. In the cycle after the close, the
fence records the bank's valid table entries that match the scope, an entry
allocated in that cycle included and one freed by a B in that cycle left
out. The 64 compares start from flops, so they stay off the port's paths.
Done follows three cycles after the last recorded B is on the port, or
three cycles after the close when nothing was recorded. The error flag is
set when the registered error report (``axm_err_*``) names a line of the
scope in the bank while the fence is open, so a failed write of the scope
answered before the close is counted too. A B counts from one cycle
before the open reaches the master to three cycles before done.

Bank and registers
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 10 12 54

   * - signal
     - at bank
     - width
     - meaning
   * - ``ctl_part_mask``
     - in
     - 9 x 16
     - partition masks, cores 0 to 7 then I/O, 0 means all ways
   * - ``ctl_mask_write``
     - in
     - 1
     - pulse when any mask is written, wakes waiting misses
   * - ``ctl_scrub_interval``
     - in
     - 24
     - cycles from a take of a scrub operation to the next offer, 0 stops
       the scrubber
   * - ``bank_init_done``
     - out
     - 1
     - level, tag and directory initialization finished
   * - ``bank_err_valid``
     - out
     - 4
     - one error event per port and cycle
   * - ``bank_err_type``
     - out
     - 4 x 3
     - ``CL2_ERR_*`` type of each port
   * - ``bank_err_line``
     - out
     - 4 x 38
     - line address of each port
   * - ``bank_err_syndrome``
     - out
     - 4 x 8
     - ECC syndrome of each port, 0 for other types
   * - ``bank_scrub_pass``
     - out
     - 1
     - pulse when the scrubber has finished a pass over every row
   * - ``bank_perf_event``
     - out
     - 13
     - one pulse per ``CL2_PEV_*`` event and cycle
   * - ``mnt_req_*``, ``bank_mnt_*``
     - in, out
     -
     - maintenance port, see Maintenance port

Every output is driven from a register in the bank. The four error ports
have fixed sources (``CL2_ERR_PORT_*`` in ``cl2_regs.vh``):

- Port 0 carries the ECC events of data-array reads (reads for a core, victim
  reads, scrub and merge reads). The array reads one line per cycle, so one
  port is enough. An uncorrectable word in a line ranks above a corrected
  one.
- Port 1 carries fill bus errors.
- Port 2 carries protocol errors.
- Port 3 carries the ECC events of victim RAM reads (the writeback engine's
  reads and the install of a taken line). They can fall in the same cycle as
  an array read, so they have a port of their own.

The register block counts every event on every port in the cycle it
arrives, so a bank never has to drop or delay an event.

``cl2_regs`` has the parameters ``BANKS``, ``SETS`` and the five ``HAS_*``
options. It contains the APB decode, the interrupt, mask, scrubber and
prefetcher registers, and three units: the error log (``cl2_errlog``), the
performance counters (``cl2_perf``) and the maintenance sequencer
(``cl2_maint``, with one ``cl2_maint_walk`` per bank).

.. list-table::
   :header-rows: 1
   :widths: 26 8 22 44

   * - ``cl2_regs`` port
     - dir
     - width
     - source or sink
   * - ``apb_*``, ``irq``
     - both
     - as the interface
     - top-level pins
   * - ``ctl_part_mask``, ``ctl_mask_write``, ``ctl_init_done``
     - out
     - 144, 1, 1
     - banks, I/O port
   * - ``ctl_scrub_interval``
     - out
     - 24
     - banks
   * - ``ctl_pf_enable``, ``ctl_pf_degree``, ``ctl_pf_distance``,
       ``ctl_pf_threshold``
     - out
     - 8, 8 x 3, 8 x 4, 6
     - prefetcher, fields of core *c* at ``[c*W +: W]``
   * - ``bank_init_done``, ``bank_scrub_pass``
     - in
     - BANKS each
     - banks
   * - ``bank_err_valid``, ``_type``, ``_line``, ``_syndrome``
     - in
     - BANKS x 4 x (1, 3, 38, 8)
     - banks, port *k* of bank *b* at field 4\ *b* + *k*
   * - ``axm_err_valid``, ``_line``, ``_bank``
     - in
     - 2 x (1, 38, 2)
     - AXI masters, B with SLVERR or DECERR
   * - ``bank_perf_event``
     - in
     - BANKS x 13
     - banks, event *e* of bank *b* at bit 13\ *b* + *e*
   * - ``adp_req_event``
     - in
     - 8
     - core port adapters, one pulse per request taken from the core's REQ
       channel
   * - ``axm_ar_event``, ``axm_aw_event``
     - in
     - 2, 2
     - top level, ``mem_axi_arvalid & mem_axi_arready`` and
       ``mem_axi_awvalid & mem_axi_awready`` of each port
   * - ``mnt_req_valid``, ``_op``, ``_line``, ``_set``, ``_way``
     - out
     - BANKS x (1, 3, 38, SET_W, 4)
     - banks
   * - ``bank_mnt_take``, ``bank_mnt_done``, ``bank_mnt_status``
     - in
     - BANKS x (1, 1, 2)
     - banks
   * - ``mnt_fence_open``, ``mnt_fence_close``
     - out
     - BANKS, BANKS
     - AXI masters, bank *b* at bit *b*
   * - ``mnt_fence_line``, ``mnt_fence_mask``
     - out
     - 38, 38
     - AXI masters, shared scope
   * - ``axm_fence_done``, ``axm_fence_err``
     - in
     - BANKS, BANKS
     - AXI masters

Read data and PSLVERR are registered in the setup phase of a transfer, and a
write takes effect in its access phase. The units share an internal register
port from ``cl2_regs``: the word address, ``PWRITE``, ``PWDATA`` and the byte
mask in both phases, a read pulse in the setup phase and a write pulse in the
access phase of a write that got no PSLVERR. Each unit answers with its read
data, a hit for its own offsets and an error flag. A unit's read data is zero
outside its offsets, so the block ORs them.

``cl2_perf`` is the exception, because an APB input must not reach a counter
flop in the cycle it arrives. It decodes the address in the setup phase only
for its hit, and registers the decode, the write data and the byte mask with
a capture pulse from the setup phase. Its read data comes from those
registers in the next cycle, which for the offsets 0x400 to 0x7FF is a wait
state, and ``cl2_regs`` registers it then. The write pulse of ``cl2_perf`` is
registered in the wait state and lands in the last cycle of the access phase.

Error, scrub and performance events are registered or tallied in the cycle
they arrive. An event at an input in cycle *t* is in the counts and the log at
the end of *t*\ +1 and is seen by a read whose setup phase is in *t*\ +2,
or in *t*\ +1 for a performance counter. ``cl2_io_decerr`` has
``clk``, ``rst_n``, ``ctl_init_done`` and every ``io_axi_*`` port.

Data array
~~~~~~~~~~

``cl2_data_array`` has the parameters ``SETS`` and ``HAS_ECC``. The command
for an access in cycle *t* arrives in cycle *t*\ -1 and is registered per
sub-bank, so each sub-bank's macros are driven from their own flops. The write
data arrives in cycle *t*. The SRAM is accessed in *t*\ +1 and the read result
is registered in *t*\ +4. One access per cycle is allowed in total. A poisoned
word gets its fresh check bits with bits 0 and 1 inverted, one XOR after the
encoder, and decodes as a double error with syndrome 03h.

.. list-table::
   :header-rows: 1
   :widths: 26 8 12 54

   * - port
     - dir
     - width
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     -
   * - ``pipe_dcmd_valid``
     - in
     - 1
     - command for an access in the next cycle
   * - ``pipe_dcmd_write``
     - in
     - 1
     - 1 writes the full line, 0 reads
   * - ``pipe_dcmd_set``, ``pipe_dcmd_way``
     - in
     - SET_W, 4
     - row
   * - ``pipe_dat_wdata``
     - in
     - 512
     - line to write, in the access cycle, check bits generated inside
   * - ``vic_take_poison``
     - in
     - 8
     - words to write poisoned, in the access cycle of a line taken from a
       victim entry, 0 otherwise
   * - ``dat_rd_valid``
     - out
     - 1
     - read result in cycle *t*\ +4
   * - ``dat_rd_line``
     - out
     - 512
     - corrected line, an uncorrectable word passed as read
   * - ``dat_rd_corrected``
     - out
     - 1
     - a word had a single-bit error
   * - ``dat_rd_uncorrectable``
     - out
     - 1
     - a word had a double-bit error
   * - ``dat_rd_syndrome``
     - out
     - 8
     - syndrome of the lowest failing word, 0 if none
   * - ``dat_rd_corr_word``, ``dat_rd_uncorr_word``
     - out
     - 8, 8
     - corrected and uncorrectable flag of each 64-bit word, 0 without a
       read

Library
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - module
     - behaviour
   * - ``cl2_rst_sync``
     - two-flop reset synchronizer, asynchronous assertion
   * - ``cl2_ram_sp``
     - ``DEPTH``, ``WIDTH``. One access per cycle, read data in the read
       register one cycle after the access cycle. Contents not reset.
   * - ``cl2_ram_1r1w``
     - same read timing, one read and one write per cycle. A read and a write
       of the same row in one cycle return the old data.
   * - ``cl2_fifo``
     - valid and ready FIFO in flops, with a count output
   * - ``cl2_secded_enc``, ``cl2_secded_dec``
     - (72,64) Hsiao SECDED. The decoder gives corrected data, single error,
       double error and syndrome.

``cl2_bank`` has the parameters ``BANKS``, ``SETS``, ``HAS_ECC``,
``HAS_ATOMICS`` and ``MSHRS`` (32, fewer only for the formal harness), the
inputs ``clk``, ``rst_n`` and ``cfg_bank_id`` (the bank number, a tie-off),
the ports of the three bank tables above and the maintenance port. ``cl2_top``
has exactly the ports and parameters of the interface document.

The bank registers its static inputs (``cfg_bank_id``, the partition masks,
``ctl_mask_write`` and the scrub interval) before they reach the pipeline. A
mask write therefore takes effect in the bank one cycle after it leaves the
registers, and its wake is delayed with it, so a woken miss replays under the
new mask.

Feature units
-------------

The far-atomic unit, the I/O-coherent port, maintenance, the scrubber, the
prefetcher and the performance counters attach to the bank through the
interfaces below. Operation codes are ``CL2_BOP_*`` (crossbar and bank
requests, 3 bits) and ``CL2_MOP_*`` (maintenance, 3 bits) in
``cl2_defs.vh``.

Read-modify-write path
~~~~~~~~~~~~~~~~~~~~~~

One merge path per bank (``cl2_bank_rmw``) serves AMOs, I/O partial writes
(``CL2_BOP_IO_MERGE``) and scrub rewrites. The operation holds its line's MSHR
and the set interlock from P4 until its write is issued, so no younger
operation reads the stale line.

- The line is read in a read window at P4, like a hit. The corrected line
  and the corrected and uncorrectable flags of each 64-bit word reach the
  merge unit instead of the response port.
- The merge unit has a fixed latency of two cycles and takes a new operation
  in every cycle. It applies the AMO to its naturally aligned word, or the
  strobed bytes of an I/O write, or nothing for a scrub, and registers the
  new line.
- The new line is written in the next write slot the arbiter grants to MSHR
  work. Check bits are generated in the data array as for any write.
- If any word of the line is uncorrectable, nothing is written, the line
  stays as it was, the operation answers with ECC_ERR, and an uncorrectable
  error is logged. Such a word is never re-encoded.

The inputs are expected straight from registers: the line and its flags
from the data array's read register, the operation fields from the bank's
own. In the first cycle the unit selects the AMO operand, computes the low 32
bits of the add and the compares, and merges the strobed bytes. In the second
it finishes the upper half, picks the ALU result and places the word in the
line. Splitting the 64-bit add and compares at bit 32 keeps both cycles well
inside the 1739 ps period at the slow corner.

.. list-table::
   :header-rows: 1
   :widths: 28 8 10 54

   * - ``cl2_bank_rmw`` port
     - dir
     - width
     - meaning
   * - ``rmw_in_valid``
     - in
     - 1
     - line read for an RMW operation
   * - ``rmw_in_kind``
     - in
     - 2
     - 0 AMO, 1 byte merge, 2 scrub
   * - ``rmw_in_mshr``
     - in
     - 5
     - owning MSHR, returned unchanged
   * - ``rmw_in_line``, ``rmw_in_uncorr``, ``rmw_in_corr``
     - in
     - 512, 8, 8
     - corrected line, uncorrectable and corrected flag per word
   * - ``rmw_in_amo_op``, ``_amo_size``, ``_offset``, ``_amo_data``
     - in
     - 4, 1, 6, 64
     - AMO operation, 1 for 64 bits, byte offset in the line, operand
   * - ``rmw_in_wdata``, ``rmw_in_wstrb``
     - in
     - 512, 64
     - I/O write data and byte strobes
   * - ``rmw_out_valid``, ``_kind``, ``_mshr``
     - out
     - 1, 2, 5
     - two cycles after ``rmw_in_valid``
   * - ``rmw_out_line``
     - out
     - 512
     - line to write, ``rmw_in_line`` unchanged when ``rmw_out_write`` is 0
   * - ``rmw_out_write``
     - out
     - 1
     - the line must be written
   * - ``rmw_out_err``
     - out
     - 2
     - status for the requester (``CL2_STATUS_*``)
   * - ``rmw_out_old``
     - out
     - 64
     - AMO old value, sign-extended for 32 bits, 0 unless the AMO was
       written

In the bank the merge path sits in ``cl2_bank_mrg`` with two stores of one
row per MSHR (``cl2_ram_1r1w``), written when a request allocates its MSHR:
the AMO operation, size, offset and operand, and the I/O write data and
strobes. The rows are read two cycles after P4 and arrive with the line. The
result goes into line buffer B of the MSHR six cycles after P4, and the MSHR
then asks for an install slot, whose P4 writes the line. An SRSP message
that would write line buffer B in that cycle is retried, and the arbiter
keeps snooping-hit captures out of it, so the writes never meet on the
write port. An AmoResult leaves on the data port in the
cycle the result is registered. The install of a scrub result writes the
data only, because the directory may have changed since the scrub read it.

We added ``rmw_in_corr`` because a scrub writes its line back only when a
word was corrected. The outcome of each kind is:

.. list-table::
   :header-rows: 1
   :widths: 16 34 14 36

   * - kind
     - condition
     - status
     - write
   * - AMO
     - offset not a multiple of the operand size
     - BUS_ERR
     - no, whatever the flags
   * - AMO
     - aligned, an uncorrectable word in the line
     - ECC_ERR
     - no
   * - AMO
     - aligned, no uncorrectable word
     - OKAY
     - yes, one word changed
   * - byte merge
     - an uncorrectable word in the line
     - ECC_ERR
     - no
   * - byte merge
     - no uncorrectable word
     - OKAY
     - yes, strobed bytes of ``rmw_in_wdata`` replace those of the line
   * - scrub
     - an uncorrectable word in the line
     - ECC_ERR
     - no
   * - scrub
     - no uncorrectable word
     - OKAY
     - only if a word was corrected, line unchanged

A misaligned AMO gets BUS_ERR because the core turns it into an access
fault, which the A extension allows for a misaligned AMO. It is decided on
the address alone, so a misaligned AMO never reports ECC_ERR. A 32-bit AMO
uses bits 31:0 of ``rmw_in_amo_data`` and changes only its four bytes. An
uncorrectable word blocks the write even when the operation does not touch
it, because the data array writes whole lines and would give that word fresh
check bits.

Maintenance port
~~~~~~~~~~~~~~~~

Each bank takes maintenance operations in its maintenance slot, one cycle in
every ``CL2_MAINT_PERIOD``, and in idle read windows (see Arbitration). The
maintenance sequencer (``cl2_maint``, one for the block) and the bank's
scrubber (``cl2_scrub``) share the port, the sequencer first.

.. list-table::
   :header-rows: 1
   :widths: 28 8 10 54

   * - signal
     - at bank
     - width
     - meaning
   * - ``mnt_req_valid``
     - in
     - 1
     - operation offered, held until taken
   * - ``mnt_req_op``
     - in
     - 3
     - ``CL2_MOP_*``
   * - ``mnt_req_line``
     - in
     - 38
     - line address for the by-address operations
   * - ``mnt_req_set``, ``mnt_req_way``
     - in
     - SET_W, 4
     - row for the by-way operations
   * - ``bank_mnt_take``
     - out
     - 1
     - the operation enters P0 in this cycle. Only an operation that was
       already offered in the cycle before is taken, and never in two cycles
       in a row.
   * - ``bank_mnt_done``, ``bank_mnt_status``
     - out
     - 1, 2
     - operation finished (memory written where it had to be), status

Scrubber
~~~~~~~~

Each bank has a patrol scrubber (``cl2_scrub``) that walks every row of its
data array and offers one ``CL2_MOP_SCRUB_WAY`` operation per row on the
maintenance port. Rows are taken in the order set 0 way 0, set 0 way 1, and
so on to the last way of the last set, and the walk then starts again. A
reset restarts it at set 0 way 0. At P4 the bank reads a valid way into the
merge path as a scrub, so the line is written back only when a word was
corrected, and an uncorrectable word is logged and left as it is. An invalid
way, or a line that an MSHR or victim entry is working on, needs no scrub and
is passed over.

The scrubber waits for ``bank_init_done``. After that it offers an operation
exactly ``ctl_scrub_interval`` cycles after the previous one was taken (the
first one that long after ``bank_init_done`` rises), provided the port is
free. An offer is held until the bank takes it. Writing 0 to the interval
stops new offers, but an operation already offered stays on the port until
it is taken. A full pass over the 8192 rows of a full-size bank takes at
least 8192 x ``ctl_scrub_interval`` cycles, because each offer also waits for
the bank to take it. An interval of 65536 gives a pass of at least 0.93 s at
575 MHz.

The port mux sits in the scrubber. The sequencer's operation goes to the
bank whenever no scrub is already on the port, so the sequencer waits for
at most one scrub operation. The sequencer never issues
``CL2_MOP_SCRUB_WAY`` itself, and ``mnt_req_line`` always carries the
sequencer's line. ``bank_mnt_done`` and ``bank_mnt_status`` carry no source,
so the bank raises them only for the sequencer's operations and never for a
scrub.

.. list-table::
   :header-rows: 1
   :widths: 28 8 10 54

   * - ``cl2_scrub`` port
     - dir
     - width
     - meaning
   * - ``SETS``, ``INTERVAL_W``, ``PASS_W``
     - param
     -
     - sets of the bank, interval width (24), pass counter width (16)
   * - ``bank_init_done``
     - in
     - 1
     - the bank has initialized its tags
   * - ``ctl_scrub_interval``
     - in
     - ``INTERVAL_W``
     - cycles from a take to the next offer, 0 stops new offers
   * - ``seq_req_valid``, ``_op``, ``_line``, ``_set``, ``_way``
     - in
     - 1, 3, 38, SET_W, 4
     - the sequencer's operation, held until taken
   * - ``scr_seq_take``
     - out
     - 1
     - the sequencer's operation was taken in this cycle
   * - ``mnt_req_valid``, ``_op``, ``_line``, ``_set``, ``_way``
     - out
     - 1, 3, 38, SET_W, 4
     - the bank's maintenance port
   * - ``bank_mnt_take``
     - in
     - 1
     - the offered operation enters P0 in this cycle
   * - ``scr_pass_count``
     - out
     - ``PASS_W``
     - passes completed since reset, wrapping. It steps in the cycle after
       the last row is taken.

``bank_mnt_take`` only selects between precomputed values inside the
scrubber, so it may arrive late in the cycle. The scrubber tells which
operation was taken from ``offered``, its registered record of a scrub left
on the port, because the bank takes only an offer of the cycle before. So
``scr_seq_take`` does not depend on ``seq_req_valid`` in the same cycle.

I/O port and prefetcher at the crossbar
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The I/O port is request source 8 and the prefetcher source 9. Each presents
one head per bank to the crossbar, as a core port adapter does, with the
opcode widened to ``CL2_BOP_W``. An I/O write head also carries the line's
data and byte strobes (512 and 64 bits), which the bank stores with the
operation at P0. I/O operations are answered to destination 8 with
``CL2_RSP_IO_DATA`` (two beats on the data port, critical half first) or
``CL2_RSP_IO_DONE`` (control port). A prefetch gets no response. The
prefetcher trains on demand misses and first hits on prefetched lines
(``bank_miss_valid``, ``_core``, ``_line``, from P4) and sends to a bank
only while that bank's MSHR count (``bank_mshr_used``, registered) is below
its programmed threshold.

I/O port
~~~~~~~~

``cl2_io_port`` turns AXI bursts into line operations and is request source 8
of the crossbar. A read half (``cl2_io_rd``) and a write half
(``cl2_io_wr``) share one head per bank. Lines of different bursts, and the
lines of one burst, travel through the four banks in parallel. We keep the
AXI order rules in the port, so the banks may answer in any order.

``cl2_io_port`` holds only instances and the wires between them. The two
halves are in turn made of units that ``cl2_io_rd`` and ``cl2_io_wr`` only
connect, so each unit can be synthesized and laid out on its own.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - unit
     - contents
   * - ``cl2_io_queue``
     - AR, AW and W queues, the open flag after ``ctl_init_done`` and the
       direct AR path
   * - ``cl2_io_head``
     - request head per bank, read and write alternation, head payload
   * - ``cl2_io_free``
     - response slots owed to each bank
   * - ``cl2_io_rslot``
     - splitter, lines waiting per bank and the ARREADY hold, read slot
       pools, slot table and head address
   * - ``cl2_io_rseq``
     - read burst entries, ID order, per-burst head links and the R
       sequencer's pick
   * - ``cl2_io_rdata``
     - read buffer arrays, slot status, S1 and S2 beat registers, R queue
   * - ``cl2_io_wctl``
     - write assembler, write burst entries, write slot state, B queue
   * - ``cl2_io_collect``
     - merge of narrow W beats into whole 256-bit words
   * - ``cl2_io_wbuf``
     - line data and strobes of the write slots of one bank

- AR, AW and W enter two-entry queues. A ready is high while its queue has
  room and the port is open after ``ctl_init_done``. An AR that finds its
  queue empty is offered to the splitter in its handshake cycle.
- A read burst takes one of 64 read burst entries. The splitter then gives
  one line per cycle a read slot in the bank of that line, in burst order,
  and links the slots of the burst. Each bank has 32 read slots (64 in a
  one-bank build, since the slot is the 6-bit transaction ID) and its own
  buffer array (``cl2_ram_1r1w``, two rows of 256 bits per slot, row
  {slot, half}), so every bank can deliver a beat in every cycle.
- The port counts, per bank, the read lines it has accepted and the bank
  has not yet granted. The first line of a burst counts from its AR
  handshake and a later line from the cycle the splitter reaches it.
  ARREADY is held low while any bank has two such lines before the grants
  of the cycle, so a master that keeps ARVALID high has at most two reads
  waiting in front of a loaded bank and waits at ARVALID for the rest.
  Granted lines, which may wait for memory for a long time, do not count.
  ARREADY depends on no input of the cycle, and a grant reopens it in the
  next cycle. A line whose bank has no older line waiting is offered as
  the head in the cycle it takes its slot, a cycle before the age pick
  could offer it, so two lines still keep a single bank busy at one grant
  every two cycles.
- The R sequencer sends a beat of a burst whose beat is in the buffer and
  that has no older burst of its ARID still sending. It picks in S0, reads
  the array and the slot's status in S1 and queues the beat in S2 into a
  four-entry R queue, and it starts a beat only when the queue has room for
  every beat in flight. The slot of a line's last beat is handed to its
  pool from S1, so that the pick and the slot decode do not reach the
  pools' busy flags in one cycle. The slot can take a new line in S1 when
  its bank has no other free slot, so a slot is free again in the same
  cycle as with a release in S0.
- Every read burst holds its head slot, the slot of its next line and the
  arrival bits of both halves of each, and compares them with the four
  banks' answering slots. The pick in S0 therefore reads only burst flops.
  The last beat of a line waits until the next line has a slot. When the
  head moves on, the burst takes the link after its new head from the slot
  table in the next cycle, or from the splitter when it links that line.
- The write assembler takes W beats in AW order and writes the strobed bytes
  of each beat straight into the write slot of its line. A line takes a slot
  in its bank at its first strobed byte and is closed by its last beat. The
  16 write slots are split evenly over the banks, 4 each with four banks.
- The collector merges the strobed bytes of each beat into a register that
  holds one word per line half, and the whole 256-bit word is written into
  the slot buffer. Each buffer has one ``cl2_ram_1r1w`` per line half with
  one row per slot, because the wrapper has no byte mask. Only the 64
  strobes of each slot are in flops. We keep a word for each half because
  a WRAP burst can leave a half and come back to it within one line, and
  the rewrite must carry the bytes written before. At full size a bank has
  4 slots, and the synthesis wrapper keeps a 4 x 256 array in flops by its
  area rule. In the two-bank layout build (8 slots) each half maps onto
  six 32 x 46 register-file macros.
- The line of a write head is read from the arrays in the cycle its slot is
  loaded into the head. It reaches the read registers one cycle after the
  head is presented, which is the first cycle the registered grant can take
  it, and stays there until the next load. ``iop_req_wdata`` is therefore
  valid from the second cycle of a write head. A line is closed at least
  one cycle before its slot can be picked, so its last word is in the array
  before the read.
- A write burst takes one of 8 write burst entries when its first beat is
  assembled. The entry counts the burst's operations in flight. The burst is
  complete when its last beat is in, every operation is done and the older
  burst of its AWID is complete. Then it queues its B.
- Every burst records the youngest older burst of its ID that is not yet
  finished. Read beats and closed write lines wait until that burst is
  finished, which passes completion down the chain in ID order.
- Each half offers its oldest waiting slot per bank. The head register holds
  an offer until it is granted, and a new head alternates between reads and
  writes when both wait.
- Every response is taken in the cycle it arrives. A bank can end a data
  message and a control message in one cycle, so the port counts the slots
  it owes each bank and hands them back one per cycle.

A read line operation asks for the half that holds the first beat the burst
reads from that line, so it is PA[5] for the first line of a burst and 0 for
the others. The port sends:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - field
     - value
   * - opcode
     - ``CL2_BOP_IO_READ``, ``CL2_BOP_IO_WRITE`` when all 64 bytes are
       strobed, ``CL2_BOP_IO_MERGE`` otherwise
   * - address
     - line address, with the critical half in bit 5 for a read. Bits 4:0
       are zero, and bit 5 is zero for a write.
   * - transaction ID
     - read slot in the bank for a read, write burst entry (0 to 7) for a
       write. The bank copies it to the response.
   * - data, strobes
     - line data with byte *i* at bits 8\ *i*\ +7:8\ *i*, and one strobe bit per
       byte. The strobes are zero and the data undefined for a read.

The port relies on the crossbar and the bank for the following:

- ``xbar_req_grant`` is a registered one-hot grant, high only while the head
  is valid, never in the first cycle of a head and never in two
  consecutive cycles for one bank. The crossbar takes the payload in the
  grant cycle, and the head changes in the next cycle.
- The bank makes source 8 eligible (``bank_src_ok``) when it has a response
  slot for destination 8 and a free MSHR. I/O operations take no
  completion-tracker entry and get no CompAck.
- An IO_READ is answered with ``CL2_RSP_IO_DATA``, two beats on the data
  port in consecutive cycles, critical half first, ``last`` on the second
  and the same status on both.
- An IO_WRITE or IO_MERGE is answered with one ``CL2_RSP_IO_DONE`` on the
  control port, sent once the write is visible to every core. A write that
  ends with an error leaves the line unchanged.
- The status is OKAY, BUS_ERR (the fill got SLVERR), ECC_ERR (uncorrectable
  word) or DEC_ERR (the fill got DECERR). The port turns DEC_ERR into
  DECERR and the other errors into SLVERR.
- The bank holds two response slots for destination 8, reserves one before
  it issues an operation that answers, and gets it back with a pulse on
  ``iop_rsp_free``.

The slot counts follow from the R and W channels, which carry one line every
two cycles. A read line holds its slot from the split to its last beat, which
is the bank latency plus about 8 cycles. A line that misses reaches its first
beat about 94 cycles after its grant with an 86-cycle memory, so it holds its
slot for about 102 cycles, and 90% of the R channel (0.45 lines per cycle, or
38.7 reads in flight at the memory) takes about 46 slots. The splitter stops
at a line whose bank has no free slot, and the lines of a random stream do
not spread evenly, so every bank gets 32 slots rather than the 12 that an
even spread would need. A burst entry is held from its AR to its last beat,
so one-line reads need about as many entries as slots, and 64 are enough.

A write line holds its slot only until its grant, normally a few cycles. The
other write slots hold lines of bursts that wait for an older write of their
AWID, so a following burst of another AWID can still deliver its data. Eight burst
entries per direction are enough for one-line bursts at full rate.

In the unit testbench, with banks that grant at once and send the first
beat 8 cycles after the grant, a stream of 64-beat bursts moves 0.498 lines
per cycle on R and on W, and the first R beat comes 17 cycles after the AR.
With banks that answer 94 cycles after the grant, one-line reads move the
following, measured from the first to the last R beat. The streaming tests
fail below 0.45 lines per cycle, 90% of the channel rate.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - one-line read stream, four banks
     - lines per cycle
     - reads open at the banks
   * - consecutive lines, 16 ARIDs
     - 0.500
     - 47.3
   * - consecutive lines, one ARID
     - 0.500
     - 47.3
   * - random lines, 16 ARIDs
     - 0.500
     - 47.8

Random lines reach 0.497 lines per cycle with two banks and 0.500 with one.
A bank that grants the port once every 19 cycles, as a bank saturated by
eight cores does, gives one-line reads 70 cycles from the first ARVALID to
the first R beat (3 x 19 - 1, plus 10 cycles of bank latency and 4 in the
port).

Because a write burst waits for the completion of the older burst of its
AWID, one-line writes that all use one AWID run at one burst per round trip
to the bank, 0.083 lines per cycle with the 8-cycle bank. Eight AWIDs bring
them to 0.492 lines per cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 8 14 48

   * - ``cl2_io_port`` port
     - dir
     - width
     - meaning
   * - ``clk``, ``rst_n``, ``ctl_init_done``
     - in
     - 1 each
     - clock, reset, every bank has finished tag initialization
   * - ``io_axi_*``
     - in, out
     - as listed
     - AXI4 slave port of the interface document
   * - ``iop_req_valid``
     - out
     - BANKS
     - registered, head for bank *b* valid
   * - ``iop_req_opcode``, ``_addr``, ``_txn``
     - out
     - BANKS x 3, 44, 6
     - head fields, stable until granted
   * - ``iop_req_wdata``, ``iop_req_wstrb``
     - out
     - BANKS x 512, 64
     - line data and byte strobes of a write head, the data valid from the
       head's second cycle
   * - ``xbar_req_grant``
     - in
     - BANKS
     - grant of the I/O head of bank *b*, seen in the cycle the payload is
       taken
   * - ``xbar_rspd_valid``
     - in
     - BANKS
     - data response of bank *b* for destination 8
   * - ``bank_rspd_opcode``, ``_status``, ``_txn``, ``_half``, ``_last``,
       ``_data``
     - in
     - BANKS x 3, 2, 6, 1, 1, 256
     - data response fields of bank *b*
   * - ``xbar_rspc_valid``
     - in
     - BANKS
     - control response of bank *b* for destination 8
   * - ``bank_rspc_opcode``, ``_status``, ``_txn``
     - in
     - BANKS x 3, 2, 6
     - control response fields of bank *b*
   * - ``iop_rsp_free``
     - out
     - BANKS
     - registered pulse, a response slot of bank *b* for destination 8 is
       free

A slot buffer has a word write port, a port that closes a line, a load
port that starts the read of a slot's line, and the strobe lookup of the
head's slot. The control numbers the write slots 0 to 15, and slot *g* is
slot *g* mod (16 / BANKS) in the buffer of bank *g* / (16 / BANKS). Writes
and closes take effect at the clock edge. The line data is valid two cycles
after a load and held until the next load, and the strobes are read
combinationally.

.. list-table::
   :header-rows: 1
   :widths: 30 8 14 48

   * - ``cl2_io_wbuf`` port
     - dir
     - width
     - meaning
   * - ``write_valid``, ``write_slot``, ``write_half``
     - in
     - 1, log2(SLOTS), 1
     - write a whole word into one half of a slot
   * - ``write_data``
     - in
     - 256
     - the word, with the beat's strobed bytes merged by the collector
   * - ``close_valid``, ``close_slot``, ``close_strb``
     - in
     - 1, log2(SLOTS), 64
     - store the strobes of a finished line and whether all 64 are set
   * - ``load_valid``, ``load_slot``
     - in
     - 1, log2(SLOTS)
     - the slot becomes the bank's write head, read its line
   * - ``head_slot``
     - in
     - log2(SLOTS)
     - slot of the bank's write head
   * - ``read_data``
     - out
     - 512
     - line of the last loaded slot
   * - ``read_full``, ``read_strb``
     - out
     - 1, 64
     - all strobes set, and the strobes of the head's slot

Prefetcher
~~~~~~~~~~

The prefetcher (``cl2_prefetch``, built with ``HAS_PREFETCH``) watches the
demand misses of each core and requests the lines that a stride or a stream
of that core will need next. A prefetch fills the L2 only. It installs with
no L1 holder, gets no response and is never retried. Each core has its own
training queue, region table and line generator, and each bank has its own
pick stage, recent-issue filter and request queue, whose head goes to the
crossbar as source 9.

.. list-table::
   :header-rows: 1
   :widths: 26 8 14 52

   * - signal
     - dir
     - width
     - meaning
   * - ``ctl_init_done``
     - in
     - 1
     - nothing is trained, queued or offered while low
   * - ``ctl_pf_enable``
     - in
     - 8
     - per core
   * - ``ctl_pf_degree``
     - in
     - 8 x 3
     - lines per window, 1 to 7 (0 counts as 1)
   * - ``ctl_pf_distance``
     - in
     - 8 x 4
     - strides from the miss to the first line of a window, 1 to 15 (0
       counts as 1)
   * - ``ctl_pf_threshold``
     - in
     - 6
     - a bank is offered prefetches only while its MSHR count is below this,
       as seen the cycle before
   * - ``bank_miss_valid``, ``_core``, ``_line``
     - in
     - BANKS x (1, 3, 38)
     - demand miss of a core, or its first hit on a line installed by a
       prefetch, a pulse from P4
   * - ``bank_mshr_used``
     - in
     - BANKS x 6
     - MSHRs in use, registered in the bank
   * - ``pf_req_valid``
     - out
     - BANKS
     - head for bank *b* offered
   * - ``pf_req_opcode``
     - out
     - BANKS x 3
     - ``CL2_BOP_PREFETCH``
   * - ``pf_req_addr``
     - out
     - BANKS x 44
     - line-aligned physical address
   * - ``pf_req_core``
     - out
     - BANKS x 3
     - core whose misses trained the prefetch, for its partition mask
   * - ``xbar_pf_grant``
     - in
     - BANKS
     - registered grant, seen in P0 as ``xbar_req_grant``

Training
^^^^^^^^

A stride is a constant distance in lines between consecutive misses of one
core inside one 4 KiB page (64 lines), from -63 to 63. A stream is a stride
of one line up or down. A disabled core trains nothing. We train on demand
misses, and on the first demand hit on a line installed by a prefetch, which
counts as a miss, with one page per region entry:

- Misses of a core enter its training queue of four, in bank order when
  several arrive in one cycle. The queue gives one miss per cycle to the
  table and drops misses that do not fit. A core issues at most one request
  per cycle, so the queue overflows only in bursts.
- Each core has four region entries, each holding a page number, the offset
  of the last miss, the stride, a 2-bit confidence and the cover (strides past
  the last miss that earlier windows already requested). A miss to a page
  with no entry takes the lowest invalid entry, else the least recently used
  one, with stride and confidence 0. It requests nothing.
- A miss at the same offset as the last one changes nothing.
- Every miss to a page makes its entry the most recently used, also one that
  changes nothing.
- While an entry holds a stream with a confidence of at least 1, a miss up
  to four lines ahead in its direction advances it, and a miss up to three
  lines behind is a late miss of the stream and is ignored. Misses of a
  stream reach the banks out of order, and this window absorbs that.
- A miss at the entry's stride from the last one also advances the entry.
  An advance moves the last offset to the miss, adds one to the confidence
  (saturating at 3) and lowers the cover by the strides advanced (one, or
  the lines moved in a stream), not below 0.
- Any other miss makes its distance the new stride, with confidence 0 and
  cover 0.

An advance triggers a window when the entry holds a stream, which is after
three misses in sequence, or when the confidence reaches 2, which is after
four misses at equal distance. Misses that arrive together in an order other
than their address order can therefore keep a stream from training, until
its misses arrive one at a time.

The window of a trigger is the lines at *k* strides past the miss for *k*
from the distance to distance + degree - 1. Steps up to the cover are
skipped, because an earlier window requested them, and the cover then
becomes distance + degree - 1. A window ends at the page boundary, so a
prefetch never leaves the 4 KiB page of the miss that triggered it. We stop
there because the next physical page of a core's data is unknown.

For example, with distance 2 and degree 3, misses at offsets 4, 7 and 10
train a stride of 3, the miss at 13 requests 19, 22 and 25, and a miss at 16
requests 28 only. A stream of misses at 4, 5 and 6 requests 8, 9 and 10, and
a miss at 7 then requests 11.

Degree and distance are read when a window is computed. A change while the
core is training affects the windows from then on.

Generation and issue
^^^^^^^^^^^^^^^^^^^^

A window becomes a job of the core's generator: first line, stride and line
count. A job that continues a queued job of the same page and stride, as the
windows of a steady stride do, is added to it. Otherwise the job takes the
second of two slots, or is dropped when both are busy. The generator offers
one line per cycle, from its oldest job, to the bank of that line.

Each bank picks one offered line per cycle, round-robin over the cores,
while its queue of two has room for that line and for the one picked in the
cycle before. A line that is not picked stays at the head of its generator,
so a window whose lines all map to one bank is issued whole. After 15 cycles
(``CL2_PF_STALL``) of offered lines without room, the bank picks every cycle
again and drops what finds the queue full, so a bank whose prefetches are
not granted holds up the cores' lines for other banks for at most that long.
A picked line is also dropped when it is among the last eight lines queued
for the bank (the recent-issue filter). Otherwise it is queued and enters the
filter.

The head of a bank's queue is offered while ``ctl_init_done`` is high and
``bank_mshr_used`` was below ``ctl_pf_threshold`` in the cycle before. The
comparison is registered so that ``pf_req_valid`` leaves flops, as the
adapters' heads do. A threshold of 0 offers nothing. The head stays in place
until it is granted, and a grant removes it, so the next head is offered the
cycle after, as in the core port adapter. With an idle queue the first line
of a window is offered nine cycles after the miss pulse.

Disabling a core clears its queue, table and jobs at once. Lines already
queued toward the banks, at most two per bank, are still offered.

.. list-table::
   :header-rows: 1
   :widths: 30 16 54

   * - storage
     - instances
     - size
   * - training queue
     - per core
     - 4 x 38 bits
   * - region table
     - per core
     - 4 x (page 32, last 6, stride 7, confidence 2, cover 5, valid) and an
       LRU order
   * - job slots
     - per core
     - 2 x (page 32, line 6, stride 7, count 5, follow line 7, bank 2)
   * - recent-issue filter
     - per bank
     - 8 x 38 bits
   * - request queue
     - per bank
     - 2 x (line 38, core 3)

Crossbar and bank
^^^^^^^^^^^^^^^^^

We want the crossbar to grant source 9 only when no other source has an
eligible head for the bank. A prefetch granted in a rotation takes a request
slot from a waiting demand request, and the loaded-hit budget counts no
prefetches. Prefetches lose little by waiting, because a full queue holds
back new lines for at most ``CL2_PF_STALL`` cycles before it drops them.

The banks raise ``bank_miss_valid`` for each core request that misses the
tags and for the first demand hit on a line installed by a prefetch, with
the requesting core. A miss is reported at its first P4 and not on replays.
Prefetch and I/O operations are not reported. Source 9 needs a free MSHR to
be eligible and no response slot.

Performance events
~~~~~~~~~~~~~~~~~~

Each bank drives ``bank_perf_event`` with one pulse per ``CL2_PEV_*`` event
and cycle. The counter block counts them, the requests of each core and the
AR and AW handshakes of each memory port.

Error log
~~~~~~~~~

``cl2_errlog`` takes the four error ports of every bank and the error report
of each AXI master, up to ``BANKS`` x 4 + 2 events per cycle.

- A tally counts the events of each counter kind straight from the output
  registers of the sources and registers the counts. The total of all
  kinds is counted from the same inputs in parallel, not summed from the
  kind counts, because the sum was too deep behind the input delay. The
  counters add the registered counts one cycle later, so the 32-bit adds
  start from flops.
- In parallel the inputs are registered, and the decode picks the event to
  log, lowest bank first, then lowest type, then lowest port with the AXI
  master last.
- ``ERR_OVERFLOW`` adds the total, or the total less one when the log takes
  an event in that cycle. Both sums are formed from the registered total,
  and the log's take only selects between them at the end, because it
  depends on the APB decode of an ``ERR_CLEAR`` write.

An event with type 0, 6 or 7 is not an error event. It is neither counted nor
logged and sets no interrupt bit.

Maintenance sequencer
~~~~~~~~~~~~~~~~~~~~~

``cl2_maint`` holds the maintenance registers and one ``cl2_maint_walk`` per
bank. A walk unit drives its bank's ``mnt_req_*`` from registers and has two
jobs:

- A single operation is loaded into the offer register of its bank when
  ``MNT_CMD`` is written. The bank of a by-address operation comes from
  ``cl2_bank_of`` of ``MNT_ADDR``, and its ``mnt_req_set`` is ``cl2_set_of``
  of the line with way 0. A by-way operation takes bank, set and way from
  ``MNT_ROW`` and sends line 0.
- A flush loads row 0 (set 0, way 0) with ``CL2_MOP_CLEAN_INV_WAY`` into
  every bank at once. In the cycle a row is taken the next one is loaded, so
  a bank that takes every cycle gets one operation per cycle. The walk never
  waits for completions.

Each walk unit counts the operations taken and not yet done, and the
operations done during the flush. ``bank_mnt_done`` carries no tag, so only
numbers are kept and a bank may finish operations in any order.
``FLUSH_PROGRESS`` is the sum over banks of the done count without its four
low bits, registered.

The end of an operation or a flush waits for the write fences in the AXI
masters (see Memory side):

- ``MNT_CMD`` opens the fence of the operation's bank in the next cycle. A
  by-address operation gives its line with a full mask, a by-way operation
  the set of ``MNT_ROW`` in the set field with a mask of that field.
- The first ``bank_mnt_done`` of that bank closes the fence one cycle later,
  and its status is kept.
- The fence's done ends the operation. ``OP_STATUS`` becomes BUS_ERR when
  the fence error is set and the kept status otherwise, and ``BUSY`` and
  the interrupt bit change in the same cycle.
- ``FLUSH_CTRL`` opens every bank's fence with an empty mask. A bank's fence
  is closed once its walk has no offer and no outstanding operation, and
  the flush ends in the cycle in which the last fence answers. That cycle
  clears ``MNT_STATUS.FLUSH`` and sets the interrupt bit, and the progress
  register already reads ``BANKS`` x ``SETS``.
- A fence error during a flush sets a flag that ``FLUSH_ERR`` reads beside
  the walks' ECC_ERR flags. Both are cleared when the next flush starts.

Commands are refused in the setup phase of the write. Nothing else can start
an operation, so a command not refused finds the sequencer idle in its access
phase.

The bank must meet the following for the sequencer and the guarantees of the
Maintenance section in the interface document:

- ``bank_mnt_take`` is high only while ``mnt_req_valid`` is high, and only
  for an offer that was on the port in the cycle before. The offer does not
  change until it is taken.
- Every taken operation gives exactly one ``bank_mnt_done``, at the earliest
  in the cycle after ``bank_mnt_take``. ``bank_mnt_status`` is valid with it.
  Operations of the bank's scrubber give no ``bank_mnt_done``.
- ``bank_mnt_done`` follows the last snoop response of the operation and the
  last W beat of its memory write, if it has one. The write has then passed
  its AW handshake and is in the write table when the fence is closed.
- A by-way operation also waits for every victim entry of its set that was
  allocated before it was taken to send its last W beat. Such a write is
  then in the write table too, so the fence of the operation waits for its
  B, and a line evicted just ahead of the walk reaches memory before the
  flush ends.
- An operation on a line that has an active MSHR waits in that line's chain
  like a request.
- A line brought back into a way after the walk has passed it is not
  cleaned again.

Performance counters
~~~~~~~~~~~~~~~~~~~~

``cl2_perf`` keeps 76 counter slots: bank *b* event *e* at 16\ *b* + *e*,
core *c* at 64 + *c*, and AXI port *p* reads and writes at 72 + 2\ *p* and
73 + 2\ *p*. Only the slots of the build have flops. Each counter has an
event register, a 32-bit low half, a carry register and a 16-bit high half.
The event is counted into the low half one cycle after it arrives, and the
carry out of the low half is added to the high half one cycle later. The
longest add is therefore a 32-bit increment from flops.

The count of a cycle is the high half plus the pending carry, joined to the
low half, and that is what a read returns. A low-half read registers the high
half plus carry of its slot in a snapshot register with the slot number, and
a high-half read of the same slot as the next read returns the snapshot. A
write to either half drops the slot's event of that cycle, and a write to the
high half also drops a pending carry, so the written value is kept exactly.
FREEZE gates the counting, and pending carries still move, which leaves the
counts unchanged.

The event inputs must be one-cycle pulses from registers. A bank pulses each
``CL2_PEV_*`` bit at most once per cycle, and hit and miss count requests of
the cores and the I/O port at their first pass through P4, not replays.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - figure
     - target
     - sum
   * - unloaded hit
     - 12
     - adapter input register 1 + crossbar 1 + P0 to P4 5 + data read 4 +
       response input register 1 = 12. The early predicted read gives 11.
   * - loaded hit
     - 96
     - A read window comes every 2 cycles. With the eight cores and the I/O
       port waiting, a rotation is 9 grants, one per source, plus the MSHR
       reads issued at the bank in it. While requests wait, the turn rule
       gives MSHR reads at most one window per three request grants, whatever
       their ages and whatever the other sources do. We charge that quota,
       3 MSHR reads per rotation, so a grant costs 8/3 cycles and a rotation
       24. The due rule only chooses which entry takes an MSHR window.

       Core: its newest request has two of its own ahead in the pool and
       arrives at least 1 cycle after the grant that returned its credit.
       It is granted 3 rotations after that grant, and its first beat comes
       10 cycles after its grant: 27 x 8/3 - 1 + 10 = 81.

       I/O read: two reads wait for the bank when it raises ARVALID, the
       earliest 1 cycle after the I/O grant that let its predecessor in.
       It is granted 3 rotations after that grant, and its first R beat comes
       12 cycles after the grant reaches the port: 27 x 8/3 - 1 + 12 = 83.

       While requests take the windows, maintenance gets only its slot, one
       cycle in 32. An operation takes a read window and its tag write closes
       one more cycle, and its replay after snoops closes one more cycle in
       an MSHR window, 4 cycles per operation. A span of 96 cycles holds at
       most 3 slots, so 81 + 12 = 93 and 83 + 12 = 95, at or under 96.

       An I/O write granted in a rotation installs its line, and the
       install's tag write closes one more cycle. The port is granted once
       per rotation, so this adds at most 3 cycles to the core figure,
       93 + 3 = 96. An I/O write takes the port's grant, so it never adds to
       an I/O read of the same rotations.
   * - throughput
     - 90%
     - Four banks give one line each every 2 cycles, 2 lines per cycle, which
       is 0.25 requests per cycle per core. At 90% a core needs 0.225. With
       three REQ credits a credit may take 3 / 0.225 = 13.3 cycles from send
       to return. With two it may take only 8.9 cycles, against a loop of at
       least 4 cycles plus the time a request waits in the pool behind other
       sources' requests to the same bank.

       When every line is evicted after its grant, each bank also takes an
       Evict for every grant. The Evict uses the non-read cycle behind a
       read, so the bank still reaches one line every 2 cycles. Each core's
       RSP port then carries 0.225 grants and 0.225 WbAcks per cycle. With
       the L1 returning a credit in the cycle after each message, a credit
       is back in use 4 cycles after a grant starts and 3 cycles after a
       WbAck starts, so a core keeps 0.225 x (4 + 3) = 1.6 RSP credits in
       the loop on average. An L1 with two RSP credits keeps up.
   * - miss to AR
     - 8
     - P3 in cycle 6 + AR register 1 + AR output queue 1 = 8
   * - R to core data
     - 3
     - R input register 1 + ``bank_rspd`` 1 + response input register 1 = 3
   * - SRSP drain
     - bound
     - At most 16 messages wait (two slots per core). Installs get exactly
       one of every four non-read cycles that no repair takes, so SRSP
       messages get the other three, and the last is issued within
       16 x 4/3 = 22 non-read cycles, which is 44 cycles, plus the
       maintenance slots. A directory repair goes ahead of all of them and
       adds 2 cycles, one per uncorrectable grant at the bank. The 44
       cycles assume none, as the loaded-hit sum does.
   * - SRSP transfer
     - none
     - A head offered in cycle *A* reaches the writeback slot in *A*\ +2.
       A core's FIFO offers its next head one cycle after the last beat of
       the previous one is taken.
   * - memory parallelism
     - 43 lines
     - 32 MSHRs per bank give 64 reads per port against the 43 needed for
       150 ns at 18.4 GB/s. Each bank then misses 0.24 lines per cycle. A
       miss holds its tracker entry from P0 to the CompAck, about the memory
       latency plus 12 cycles, so it needs 0.24 x (86 + 12) = 24 of its 32
       entries. Victim entries free at the last W beat.
   * - streaming miss
     - 4.5 cycles
     - At 90% of the 43 lines a bank takes a miss every 4.5 cycles. A
       forwarded fill uses no pipeline cycle, so a miss that evicts a line
       costs its request (a read window), its install and the L1's WriteBack
       or Evict (two non-read cycles) and the install's tag-write cycle, 4
       cycles. A fill that cannot be forwarded adds a send from the line
       buffer and its read window.

The loaded-hit sum assumes:

- L1s that return RSP credits in the cycle after each message, and an I/O
  master that takes R and B beats at once.
- Hits that meet no snoop, maintenance operation or I/O write of their own
  line. Hits that do are treated under Worst hit at one bank.
- At most 3 MSHR reads at the loaded bank per rotation, which the turn rule
  enforces however many entries want a read. Stores of other cores to
  shared lines and I/O write replays can only make MSHR reads wait longer
  (see Arbitration), never take more windows from the hit.
- One-line I/O reads. I/O writes to the loaded bank, and reads of several
  lines, share the port's one grant per rotation and lengthen the I/O
  figure, but never the cores'.
- No uncorrectable grant at the bank (see Arbitration).

Store hits that cause dirty writebacks use non-read cycles, but their data
writes can hold a read window through the set interlock. The loaded-hit
test runs that mix as well and prints its maximum.

A destination held for its MSHR read (see Response slots) loses its place
in the rotation until the read is picked. A core is held only while it has
an MSHR read of its own, which a hit that meets no operation of its line
never has. The I/O port is held while a parked write of its own lacks its
slot, which delays the port's next request and not the cores.

Worst hit at one bank
~~~~~~~~~~~~~~~~~~~~~

This bound holds for one bank with two active cores and four MSHRs, under any
traffic of the other core, any fills, SRSP messages, replays and installs,
and any maintenance and scrub operations. It counts from the cycle a core's
head comes into view at the bank's request arbiter (``cl2_req_arb``) to its
first beat on ``bank_rspd``, for a request that P4 grants from the data
array and whose source is eligible (``bank_src_ok``) in every cycle until
its grant. How long a source waits to become eligible depends on MSHR
turnover, and with it on memory, snoop responses and CompAcks, so it is not
part of the bound.

A request slot can stay closed for several reasons:

- The cycle after a grant holds a read at P0, and an AMO adds two merge-path
  cycles.
- A maintenance operation takes a read window, and its tag write slot
  closes one more cycle.
- One read window in four goes to MSHR work once three requests have been
  granted since the last one.
- Non-read work takes the cycle after a P0 that held no non-read operation,
  and the tag write slots of installs fall between.
- No read window opens while the repair queue holds an entry.

An idle window goes to maintenance only after a request window that no
request took, and the 32-cycle period adds maintenance operations on top. With
every other input of ``cl2_bank_arb`` free, the solver reaches closed runs
of 33 cycles while some source is eligible and proves that none is longer
than 34 (44 under the earlier rules, which gave an idle window after any
read window and closed five cycles per maintenance operation). The take is
decided from the offer of the cycle before, which adds to the run. We take
34 as the bound, so a request slot opens at least once in every 35 cycles
(see Hit latency under contention in the verification document). The due
rule, the hold and the I/O MSHR limit leave the figures unchanged, because
MSHR reads take windows only under the turn rule and the other two change
only eligibility.

The bound assumes no uncorrectable grant. The solver proves it with the
repair queue empty, and proves separately (``bank_arb_fix_room``) that the
queue has room for every push when every request, replay and send may come
back uncorrectable. Each such grant can close the read windows for up to
10 cycles (see Arbitration).

The head is a candidate in every request slot from the cycle it comes into
view, so each of those slots is granted to one of the two cores. Within two
rotations the head sees at most two grants to the other core, so it is
granted in the third request slot at the latest:

.. list-table::
   :header-rows: 1
   :widths: 40 14 46

   * - step
     - cycles
     - sum
   * - head in view to P0
     - 105
     - (2 + 1) x (34 + 1)
   * - P0 to the first beat
     - 8
     - cycle 3 to cycle 11 of the unloaded hit, 7 with the early read of
       the predicted way
   * - head in view to the first beat
     - 113
     - 105 + 8

With *n* sources in the rotation the same argument gives 2(*n* - 1) grants
to others and a bound of (2(*n* - 1) + 1) x 35 + 8 cycles. The eight cores
and the I/O port make *n* = 9, which gives 17 x 35 + 8 = 603 cycles. The
prefetcher is the fill source and takes only slots that no other source can
use, so it adds nothing. The loaded-hit sum above charges 4 cycles per
maintenance operation and counts only the slot. An idle window follows a
request window that no request took, which cannot happen while an eligible
request waits at the crossbar.

Worst hits under load
^^^^^^^^^^^^^^^^^^^^^

The loaded-hit budget covers a hit that meets no snoop, maintenance
operation or I/O write of its own line. A hit that does meet one parks at
P4 behind it, and its figure is the time to its P4 in the loaded rotation
plus the time the operation holds the line plus its own replay. We use
these terms:

- A core request reaches P4 at most 89 cycles after its valid (the 93 of
  the budget less P4 to the first beat).
- A replay that is alone at the bank waits at most three request grants and
  one window, 8 cycles, and one maintenance slot, 4 cycles, so 12 cycles
  from its wake to its P0, and 8 more to its first beat. With *k* MSHR
  reads picked ahead of it, its wait is 4(*k* + 1) windows (see
  Arbitration).
- A snoop round trip is at most *S* = 23 + 44 + *D* cycles from the P4 of
  the snooping operation until its replay wants a read. 23 cycles is the
  difference between the snooped hit of ``top.snooped_hit`` and the
  unloaded hit, 44 cycles is the SRSP drain bound and *D* is the time the
  L1 takes to answer.
- Each reader chained ahead on the line takes one window and leaves the
  next to requests, 4 cycles. This assumes that a ReadShared granted while
  another ReadShared of its line waits in the chain gets DataShared, so
  chained readers never snoop each other. *r* is the number of readers
  ahead (at most 7).

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - case
     - worst, cycles
     - sum
   * - core hit, eight cores and the I/O port reading and writing, no
       operation of its line
     - 96
     - loaded-hit budget with the tag writes of the I/O writes, MSHR reads
       within the turn quota
   * - I/O read with *w* I/O writes to the bank ahead of it at the port
     - 95 + 24 *w* + *H*
     - each request ahead at the port costs one more rotation, and *H* is
       the time the port is held for a parked write of its own
   * - I/O write, to its grant
     - 83 + 24 *w* + *H*
     - the same rotation as an I/O read less the 12 cycles to the R beat
   * - I/O write, to its B
     - no closed figure
     - see below
   * - core hit that meets an I/O write of its own line
     - 193 + *D* + 4 *r*
     - 89 + *S* + 12 for the write's replay + 5 to its P4 and the wake +
       4 *r* + 12 + 8
   * - hit under a full flush, no operation of its line
     - 93
     - loaded-hit budget, flush operations only in their slot
   * - hit that meets a flush operation of its line
     - 194 + *D* + *L*
     - 89 + *S* + 12 + 5, then the replay misses: 12 + 6 to ARVALID, the
       memory latency *L* and 3 from the first R beat
   * - hit with the scrubber at 16 cycles, no scrub of its set
     - 93
     - loaded-hit budget, one scrub per 32-cycle slot
   * - hit that meets a scrub of its set
     - 134
     - 89 + 24 for the scrub's merge and install under the set interlock +
       1 + 12 + 8
   * - hit while a core stores to shared lines, no snoop of its line
     - 93
     - loaded-hit budget, the store's replay counted among the 3 MSHR
       reads of a rotation
   * - hit that meets a snoop of its line
     - 176 + *D* + 4 *r*
     - 89 + *S* + 12 + 4 *r* + 8

*H* is at most the time the port's oldest answer at the bank takes to
leave (its grant to the adapter's drain) plus 12 cycles for the write's
pick, because the held port takes no new slot.

An I/O write cannot be given a bound to its B in cycles of the L2 alone:

- A line held by a core is snooped first, which adds the round trip *S*
  and with it the L1's answer time *D*.
- A line that misses is read from memory first, which adds the memory
  latency *L*.
- The B waits until every line of the burst is done and the older burst of
  its AWID is complete, so it also carries the whole chain of earlier
  bursts of that ID, each with its own *S* and *L*.

For one line that hits with no snoop and no older burst of its ID, the
bank's work is the grant (83 + 24 *w* + *H*), then 24 cycles for its P0 to
P4, the merge into line buffer B and the install, as for a scrub. The
IO_DONE answer and the B queue of the port follow. A snoop adds
*S* + 12 for the write's replay, and a miss adds the 8 cycles to ARVALID,
*L* and the install after the fill. Every case that meets an
operation of its own line is above 96 cycles even with *D* = 0 and
*r* = 0, because the hit reaches P4 late in the loaded rotation and then
waits for a snoop round trip or a write. These cases stay on the
known-issues list. The 24 cycles of a scrub are the merge
path's write to line buffer B 6 cycles after P4, the install's wait for a
non-read cycle (at most 8 cycles while SRSP messages wait) and its P0 to
P4, with the scrub's own P0 to P4 before them.

Bank internals
--------------

Every bank operation enters the tag and directory pipeline at P0 and takes
effect at P4. All tag, directory and pLRU writes happen at P4, and the MSHR,
tracker, snoop and victim tables are updated from the P4 outcome, so P4 is the
one point where operations take effect in issue order. The pipeline never
stalls. An operation that finds its line busy parks in its MSHR and is
replayed later.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - unit
     - file
     - job
   * - arbiter
     - ``cl2_bank_arb``
     - read and non-read windows, MSHR and writeback-slot picks, response
       slots, ``bank_req_open`` and ``bank_src_ok``
   * - pipeline
     - ``cl2_bank_pipe``
     - P0 to P4 stage registers, tag initialization, AR launch, tag,
       directory and pLRU write rows, repair holds, outcomes to the tables
   * - data array command
     - ``cl2_bank_dcmd``
     - early read of the predicted way at P2, data array command for the P4
       slot at P3
   * - line buffers
     - ``cl2_bank_lbuf``
     - install reads, line buffer B writes, snooping-hit captures and their
       ECC flags, array write data, victim read alignment
   * - rows
     - ``cl2_bank_rows``
     - tag, directory and pLRU arrays with row forwarding (instances
       ``u_tag_ram``, ``u_dir_ram`` and ``u_plru_ram`` under ``u_pipe.u_rows``)
   * - match
     - ``cl2_bank_match``
     - P3 tag compare, address match against MSHRs and victim entries, victim
       choice, P4 pins, chain and victim-entry state
   * - request decision
     - ``cl2_bank_decide``
     - P4 outcome of a request and its directory entry
   * - maintenance decision
     - ``cl2_bank_mnt``
     - P4 outcome of scrubs, cleans and clean-and-invalidates, with the P3
       victim-entry set match and the give-way check of by-way operations
   * - directory repair
     - ``cl2_bank_fix``
     - queue of lines whose grant was answered ECC_ERR after the directory
       recorded the requester
   * - merge path
     - ``cl2_bank_mrg``
     - AMO operand store, ``cl2_bank_rmw``, results into line buffer B,
       AmoResult
   * - events
     - ``cl2_bank_events``
     - error ports, performance events, demand misses, MSHR count
   * - scrubber
     - ``cl2_scrub``
     - patrol walk and the maintenance port mux, built with ``HAS_ECC``
   * - SRSP handling
     - ``cl2_bank_srsp``
     - P3 write and directory decisions and P4 outcome of snoop responses,
       WriteBacks and Evicts, held WbAcks
   * - pLRU
     - ``cl2_plru``
     - masked tree walk and touch update
   * - MSHR file
     - ``cl2_mshr``
     - 32 entries, chains, way pins (entry state and update). Payload and
       directory copy in ``cl2_mshr_table``, joined requesters in
       ``cl2_mshr_join``, fill and snoop-data forwarding in ``cl2_mshr_fwd``,
       AR register and fill beats in ``cl2_mshr_ar``, wake-ups in
       ``cl2_mshr_wake``
   * - tracker
     - ``cl2_ctrack``
     - 32 entries, reserved at P0, active from the grant to the CompAck,
       snoop hold
   * - snoop engine
     - ``cl2_snoop``
     - 40-entry table (0 to 31 for MSHRs, 32 to 39 for victims), one
       outstanding snoop per core
   * - victim buffer
     - ``cl2_victim``
     - 8 entries with their data in two RAMs, back-invalidation, AW and W
   * - writeback slots
     - ``cl2_wbslot``
     - one SRSP message per core, its data in two RAMs
   * - response unit
     - ``cl2_bank_rsp``
     - data-port schedule, beats from the array, line buffers and fills,
       control port

Read windows open dynamically. An operation that sends data (a new request, a
replay or a send from a line buffer) may issue in any cycle unless one issued
in the cycle before, because each read uses the output for two beats. The
other cycles take SRSP messages and installs. While MSHR read work waits, the
window is closed to new requests once in every four windows, and installs get
at least one non-read window in four while SRSP messages wait. No operation is
issued in the cycle an install writes the tag array.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - stage
     - work
   * - P0
     - payload mux (crossbar, MSHR read port, writeback slot read port), MSHR
       and tracker allocation, tag, directory and pLRU read (with the MRU way)
   * - P1
     - an install reads half 0 of its line buffer
   * - P2
     - rows in the read registers with forwarded rows applied, an install
       reads half 1, set and line match against MSHRs and the MSHR pins of
       the set registered, early read of the predicted way registered
   * - P3
     - tag compare, address match against victim entries (and MSHRs for a
       by-way operation), AR launch, victim choice, data array command
       registered, the P4 pins registered
   * - P4
     - decision, tag, directory and pLRU writes, data array access with the
       write data, table updates, response scheduling

At P4 a request is decided in this order:

1. An AMO is answered at its first P4, with no snoop and no fill, when the
   build has no AMO unit or the operation is above maxu (UNSUPP) or its
   address is not aligned to its size (BUS_ERR). Its MSHR and tracker entry
   are freed. Every other AMO frees its tracker entry at its first P4 and
   goes on like a ReadUnique.
2. A request whose line has an active MSHR waits at the tail of that line's
   chain, except that a core's new ReadShared joins the tail when its merge
   window is open (see below).
3. A request whose line is held by a victim entry takes the entry's data
   when the entry holds dirty data, its back-invalidation is over, its write
   has not started and the line no longer hits in the tags. It then pins a
   way, sends no AR, installs the data as dirty and the entry is freed
   without a memory write. Otherwise the request waits until the entry
   retires (memory is then current, because the AXI master holds the read
   until the writeback's B) or until it can hand its data over.
4. A hit on a way pinned by another MSHR (a way chosen as a victim, or
   reserved by a miss in flight) waits for a way.
5. A hit is granted from the data array (or with UpgradeAck), or sets up its
   snoops, pins its way and parks. A snooping hit still reads the array in
   its P4 slot, and the line goes into the MSHR's line buffer B. An AMO
   snoops every holder, itself included, with SnpInvalidate. With no holder
   left its line is read into the merge path, the MSHR pins the way and
   keeps the line until the install of the result, and later requests of
   the line wait in its chain.
6. A miss takes the victim chosen at P3 (an invalid way first, then pLRU
   over the partition mask minus pinned ways). A valid victim takes a victim
   entry, is read from the data array in the same P4 slot and is
   back-invalidated. With no way or no victim entry the miss waits for a way
   and is woken by any pin release in the set, any victim retirement or a
   mask write.

An AMO that misses installs its fill, or the data of a victim entry, with
no L1 holder and then replays, so it executes like a hit. A fill error is
answered with AmoResult BUS_ERR on the control port from the MSHR's send.

The victim choice at P3 counts a pin released at P4 in the same cycle as
still held, and the way that a request at P4 in the same set may pin as
taken, and the partition mask is the one sampled at P2. A miss that found
no way at P3 while P4 sees a free one replays at once instead of waiting, and
a mask write while the request is at P2, P3 or P4 wakes it.

A ReadShared merges onto the chain tail while that MSHR is a ReadShared
miss with its way pinned that has not sent a grant, installed, had a fill
error or taken victim data, and while none of its operations is in the
pipeline. Each MSHR records up to seven merged cores besides the first
requester (one bit per core with its transaction ID, tracker entry and
critical half). The merged request's own MSHR retires at P4 and gives its
response slot back. A fill with merged requesters is never forwarded. It
installs with every requester as a sharer and sends DataShared once per
requester from the line buffer, and a fill error answers every requester
with BUS_ERR. A core that is already a requester of the MSHR chains instead.

A miss MSHR retires at the later of its install and its grant, and its way
stays pinned until then. The response slot of a request is reserved at P0,
given back at P4 when the request parks, and reserved again when its replay,
send or forwarded fill is picked. A WriteBack or Evict reserves a WbAck slot
when it is picked.

Maintenance operations take an MSHR as well, with source number 10, and are
decided at P4 by ``cl2_bank_mnt``. A by-way operation names its set in the
MSHR's line at P0 and takes the line held in its way at P3. On that first
pass it gives way if any operation of its set is at P3, because that
operation matched the MSHRs before the line was known. It then stays out of
the chains and takes its first pass again.

- A line with an active MSHR makes a clean wait in that line's chain, and a
  line in a victim entry makes it wait for the entry. A by-way clean also
  waits for every victim entry of its set.
- A clean snoops an owner with SnpShared, a clean-and-invalidate every
  holder with SnpInvalidate, and both replay after the snoops.
- A dirty line is then handed to a victim entry with no holders, which reads
  it in the same P4 slot and writes it to memory. A clean keeps the line in
  the tags with the dirty bit cleared, a clean-and-invalidate clears the tag
  and the directory entry. The MSHR waits for the victim entry to retire,
  so ``bank_mnt_done`` follows its last W beat.
- A line that is absent, or a way that holds no line, ends the operation at
  once.
- A scrub never waits. It passes over an invalid way, a line that an MSHR
  or a victim entry is working on, a pinned way and a line an L1 owns, which
  can be written back at any time. Otherwise the line goes into the merge
  path.

``bank_mnt_status`` is ECC_ERR when the victim entry of the operation read an
uncorrectable word, and OKAY otherwise. The bank sees no write response, so
a memory write that got SLVERR or DECERR is reported by the AXI master on
its own error port and to the sequencer through the write fence, not in the
status.

Line buffer A takes the R beats of fills. Line buffer B takes WriteBack data
merged into an MSHR that has not installed, the line of a snooping hit and
merge results.
It is written a full line per cycle. Their read ports are shared by installs
(P1 and P2) and sends (two and three cycles after P4), and the arbiter does
not issue an install on the line buffer of a send issued three to seven
cycles earlier. The install's buffer is judged with a WriteBack merging into
its MSHR at P4 in the same cycle already counted, because that merge moves
the MSHR to line buffer B before the install's P0.

A snooping hit completes in one of two ways:

- The snoop response that closes its last outstanding snoop and brings the
  owner's data, for a ReadShared or ReadUnique, answers the requester
  through the forward path. The path is reserved at the response's P3 when
  the requester has a free response slot, the data port is free two and
  three cycles later and no fill forward starts in that cycle. At P4 the
  line is taken from the writeback slot and goes to the core in the next
  two cycles, the array takes it in the P4 write slot, the directory takes
  the owner's change and the requester's grant together (for a ReadShared
  the grant type of its first P4), and the MSHR retires.
- Otherwise the response writes its data into the array and into line buffer
  B, and when the snoops are over the MSHR is picked as a send. It then
  decides again from the directory like a replay, except that a snooped
  ReadShared keeps the grant type of its first P4, and answers from line
  buffer B without reading the array.

A WriteBack or Evict can reach the bank while an MSHR or victim entry of its
line has decided a snoop of that core. The snoop may be outstanding, or it
may still wait in the snoop engine because the core owes the bank the answer
to another snoop. The message is the core's data or clean reply to that
snoop. A WriteBack writes its data into the array and line buffer B of a
snooping hit, or into the victim entry, and either message takes the core
out of the directory entry. The snoop table is left alone, so a decided
snoop is always sent. The engine sends a waiting snoop once the core is
free, and the core, which no longer holds the line, answers SnpRespI. That
response only closes the snoop. It brings no data, so it never takes the
forward path, and its directory write leaves the directory entry as the
WriteBack or Evict left it. The snoops of the MSHR or victim entry are over
only when this answer arrives:

- An MSHR then goes on as after any snoops. A snooping hit answers from
  line buffer B, which holds the WriteBack's data, or after an Evict the
  line read from the array. An operation that replays after its snoops
  reads the array, which the WriteBack has written.
- A victim entry's back-invalidation is then over. It hands its data to a
  waiting miss, writes memory or is freed.

The WbAck goes out at the message's P4 unless the core's outstanding snoop
in this bank is for the same line, so a WbAck is held only for a snoop
already sent. A held WbAck is released by the core's snoop response at its
P4, and its WbAck slot is handled as described under Response slots. The
hold is decided from the engine's registered outstanding snoop, so a snoop
sent in the cycle of the message's P4 or later does not hold the WbAck. The
core then gets that snoop after its WbAck, which the interface allows.

The array read of a snooping hit lands in line buffer B three or four cycles
after its P4. An SRSP message with data is retried at P3 if that write falls
in its own P4 slot, or if a capture of its line is still to come, so line
buffer B never takes two writes in a cycle and never loses newer data to an
older capture.

The directory entry that a snoop response, WriteBack or Evict writes at P4
is decided at P3 and registered, with the requester's grant already applied
for the forward path. It starts from the hit way's entry of the P3 row,
which has the P4 write of that cycle applied and so equals the entry P4
sees, and the requester's core is read from its MSHR at P3. Both entries,
with and without the grant, are registered, and P4 only selects one by the
registered forward reservation and decides whether it is written.

A snoop response is matched against the snoop engine's table at P2. The core
port has already dropped every response that answers no snoop outstanding at
the port. The response matches when its tag index names a valid entry (0 to
39) with a snoop outstanding to the sending core, and the engine registers the match and the
entry's snoop opcode for P3. A core has one SRSP message in the pipeline at
a time, so the match still holds at P4. A response that matches nothing is
dropped. It leaves its writeback slot at P4 and changes nothing else: no
array, line buffer or directory write, no snoop close and no WbAck release.
If its core has a held WbAck, it gives back the WbAck slot it reserved. A
SnpRespS or SnpRespSData to a SnpInvalidate is written to the directory as
the I answer, so its core leaves the entry.

Directory repair after ECC_ERR
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A hit that reads the array writes its grant into the directory at P4, but
the ECC result of the line is known only at the first beat, three or four
cycles later. We keep the hit at 12 cycles and correct the directory
afterwards:

- The response unit marks every core grant read from the array. When the
  first beat of such a grant has an uncorrectable word, the line and the
  core go into a four-entry repair queue (``cl2_bank_fix``).
- The arbiter takes a repair ahead of any other non-read work. The repair
  runs through P0 to P4 like other operations and at P4 removes the core
  from the owner and sharer fields of the line's entry. It reads no data.
- From the grant's P4 until the repair's P4, a hit on the line that needs a
  snoop, a miss in its set and a maintenance operation in its set replay at
  P4, and no miss in the set starts its AXI read at P3. These are the only
  operations that could snoop the core before the repair or evict the line.
  A hit that needs no snoop goes on, and the repair later takes the core out
  of the entry it wrote.
- A snooping hit answered from line buffer B knows the ECC result of its
  line at P4, so a requester answered ECC_ERR is never recorded.

I/O and prefetch operations
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The bank tells I/O operations (source 8) and prefetches (source 9) apart by
their source, so the pipeline and the MSHRs keep the 2-bit request code. An
I/O read and a prefetch run as a ReadShared. An I/O write and an I/O merge
keep the ReadUnique and CleanUnique codes. No AR is started for them at P3
and no early read at P2. A merge that misses sends its AR from the MSHR.

- The I/O port is eligible with a free MSHR and a response slot for
  destination 8. A prefetch needs a free MSHR only, and its response-slot
  count stays full because it is never answered. Neither takes a tracker
  entry.
- An I/O read has no L1 copy of its own. A hit with no owner is answered
  with ``CL2_RSP_IO_DATA`` and writes the directory entry back unchanged. A
  hit with an owner sends SnpShared to the owner and completes from line
  buffer B after the snoop, because the snoop data forward serves cores
  only. A miss installs with no holder and is answered from the line buffer,
  and a failed fill answers BUS_ERR, or DEC_ERR when the fill returned
  DECERR.
- A prefetch is dropped at P4 when its line hits in the tags, is held by a
  victim entry, or, on its first pass, has an active MSHR. Otherwise it
  allocates as a miss under the partition mask of the core in its
  transaction ID, installs with no holder and a clean entry, and retires at
  its install. A prefetch MSHR takes no joined readers, so a demand request
  for its line waits in the chain and hits after the install. A failed
  prefetch fill is logged on the fill error port and nothing is installed.
- I/O and prefetch fills are never forwarded from the R beats.

``CL2_PEV_PF_ISSUE`` pulses when a prefetch allocates for a miss.
``CL2_PEV_PF_USEFUL`` pulses on the first core hit to a way whose line a
prefetch installed. We keep one bit per way and set (``cl2_bank_pfuse``, a
``SETS`` x 16 RAM). Every install writes its way's bit, set for a prefetch
and clear otherwise, and the first core hit clears it. The row is read at P2
and written at P4, and the rows written by the two operations ahead are
forwarded. The same first hit is also reported on the demand miss port
(``bank_miss_valid``, with the core and line of the hit), so the prefetcher
trains on it as on a miss and a stream it covers keeps advancing.

I/O writes and merges end in the merge path, as an AMO does. The write data
and strobes are stored with the operation when it allocates its MSHR, in a
``cl2_ram_1r1w`` beside the AMO operands.

- A hit with L1 holders sends SnpInvalidate to every holder and replays
  after the snoops. With no holder left the line is read into the merge
  path as a byte merge, and the result is installed dirty with no holder.
- An I/O merge that misses fills first and then replays like a hit. A
  failed fill is answered BUS_ERR from the MSHR's send, or DEC_ERR when the
  fill returned DECERR.
- An I/O write of a whole line that misses reads no memory. It allocates
  its way, evicting the victim as any miss does, and merges at once over
  the victim's read, or over nothing when the way was empty. The flags of
  the old words are dropped, because they belong to the victim.
- An I/O write of a whole line that hits merges like a partial write, so an
  uncorrectable word in the line refuses it with ECC_ERR and leaves the
  line unchanged, as the AXI slave behaviour of the interface requires.
- The ``CL2_RSP_IO_DONE`` goes out on the control port at the install of
  the result, when the line is in the array. A merge that found an
  uncorrectable word writes nothing and answers ECC_ERR.

The AXI master marks an R beat that carried DECERR on ``axm_r_dec`` beside
``axm_r_err``, and the MSHR keeps the mark with the fill error, so an I/O
operation whose fill got DECERR is answered DEC_ERR. A core is answered
BUS_ERR for either error.
