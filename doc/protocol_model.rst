Protocol models
===============

The coherence protocol of a bank and the bank pipeline that reads and writes
its state are checked with rumur before the RTL is written. There are two
Murphi models in ``model/``:

- ``cl2_protocol.m`` is the message-level protocol of one bank, its L1s, the
  I/O port, maintenance and memory, with every transient state.
- ``cl2_pipeline.m`` is the bank pipeline cycle by cycle, with its tag,
  directory, MSHR and victim tables.

``model/run.sh`` builds and runs both (``make model``). It fails when a model
reports an error, a deadlock or a liveness failure, or does not finish its
whole state space within five minutes. There is no depth bound. The rules that
the models fixed are listed under `Protocol rules`_ and bind the RTL and the
testbench alike.

Message-level model
-------------------

The model has up to three cores, two line addresses, the I/O port, the
maintenance sequencer and one bank whose cache is a single set of one way, so
every miss to the second line evicts the first. Cores and addresses are
scalarsets.

The bank contains:

- the tag and directory entry of the way (valid, line, L2-dirty, holder per
  core as none, sharer or owner),
- one active MSHR per line with its requester, merge state, line buffer and
  the directory state it holds until install,
- a chain per line in which requests that cannot merge wait in arrival order,
  from the cores, the I/O port and maintenance alike,
- a victim entry per line with the back-invalidation state of every holder,
- the completion tracker as a count of grants without CompAck per line and
  core,
- memory, with the write table that holds a read of a line whose write has
  not had its B response.

SRSP is one FIFO per core, and the bank processes its head as the core's
writeback slot without any MSHR. Grants travel on RSP, one slot per core and
line. The other channels are folded into the events at their ends (see `Left
out`_).

The L1s follow their obligations. A snoop is answered as soon as it arrives,
whatever the core has outstanding. A core with a WriteBack or Evict
outstanding answers "I, no data". E goes to M silently with a store. A
CleanUnique is answered with UpgradeAck, or with DataUnique when the copy was
lost to a snoop. Every grant is followed by a CompAck. Every message that a
state does not expect is a model error, on the L1 side and the bank side.

The operations done at the bank work as follows:

- **AMO** from a core in I or S. The bank snoops every holder with
  SnpInvalidate, the requester included, takes the owner's dirty data and
  fills on a miss. It then reads the old value, writes the new one, and sends
  AmoResult. The line ends dirty in the L2 with no L1 copy.
- **I/O read.** An owner is snooped with SnpShared and becomes a sharer if it
  answers S. Sharers are not snooped. A miss fills the line into the L2. The
  I/O port is never listed as a holder.
- **I/O full-line write.** Every holder gets SnpInvalidate and its data is
  discarded. A miss takes a way without reading memory. The line is written
  dirty in the L2.
- **I/O partial write.** Handled as a ReadUnique whose requester has no L1.
  Every holder gets SnpInvalidate, the owner's dirty data is taken, a miss
  fills, and the strobed bytes are merged into the line.
- **Clean by address.** An owner is snooped with SnpShared for its data. A
  dirty line is then written to memory and left clean in the L2, and every
  copy stays.
- **Invalidate by address.** The line moves to a victim entry as on an
  eviction. Every L1 copy is back-invalidated, dirty data is written to
  memory, and the way is left empty.

AMO, I/O and maintenance operations never merge. Like ReadUnique they wait in
the chain of their line behind the active MSHR.

Data is tracked relative to the last write of each line. A store, an AMO or
an I/O write makes its copy ``LATEST`` and every other copy of the line (L1s,
messages in flight, data array, line buffer, victim entry, write table,
memory) ``OLD``. Two values are enough, because a stale copy that reaches a
load, a grant or a merge is caught as ``OLD``.

The model checks:

- single writer or multiple readers for every line,
- every grant carries the latest write, and every valid L1 copy holds it,
- every AMO, I/O read and partial write reads the latest write at the bank,
- a clean or invalidate by address leaves memory, or the write on its way to
  memory, holding the latest write, and an invalidate leaves no L1 copy,
- inclusion with a matching directory entry: every L1 copy is listed in the
  tags, in an MSHR that has not installed yet, or in a victim entry that is
  still back-invalidating that core, and an L1 in E or M is listed as owner,
- at most one owner, and no sharer beside it,
- no deadlock (rumur's stuttering check),
- liveness: from every state each core can finish its transaction, the I/O
  port and maintenance can finish their operations, and each line can drain
  its MSHR, chain and victim entry.

Pipeline model
--------------

The pipeline model has three cores, three line addresses, one set of two ways
and at most two requests per core. One rule is one clock cycle: the arbiter
issues at most one operation into P0, P1 reads the tag and directory arrays,
P3 compares the tags, P4 decides and writes the tables, and every stage moves
on. A read in the cycle of a write returns the old row, as the one-read,
one-write directory array does.

Read windows open every other cycle. Requests, replays and snoop completions
are issued in a read window. Installs are issued in the cycle between, and
take the data array in the cycle after P4. The model contains exactly the
hazard rules of the architecture:

- the directory row written at P4 is forwarded to every younger operation
  that has read it,
- an install blocks issue to the set until its data write is done,
- no operation is issued into the cycle in which an install writes the tag
  array,
- a hit on a line that is the victim chosen by an older miss is treated as a
  miss, together with the extension found below (rule 14).

A request that finds its line busy parks in its MSHR and replays when the line
and its victim are free. Snoops, fills and back-invalidation are abstracted to
single events that can happen in any cycle. The model checks that no two cores
are granted ownership of one line, that every decision at P4 uses the current
tag and directory row, that inclusion holds, that nothing deadlocks, and that
every request retires.

Left out
--------

To explore the whole state space at three cores within five minutes, the
message-level model folds some channels into the events at their ends and
limits how much runs at once. Each cut and what it leaves out:

- A request reaches the bank as it is sent. This leaves out a request that is
  overtaken on the way by a later request of another core. The bank sees the
  same orders, and the sender's transient state answers snoops as the state
  before it did.
- A snoop reaches the L1 as it is sent. This leaves out L1 actions between
  the two, each of which can happen before the send with the same answer.
- The CompAck reaches the bank as the L1 takes its grant, so the tracker
  holds snoops while the grant is in flight. This leaves out a WriteBack or
  Evict that overtakes its own CompAck, and snoops held during the CompAck's
  flight.
- WbAck and AmoResult are taken by the L1 as the bank sends them.
- In the two-line runs at most two requesters (cores, the I/O port,
  maintenance) have an operation outstanding at once. Two cores can therefore
  always run together, and the two-core run without the I/O port and
  maintenance is not limited. Three cores never have a request each in
  flight there, so three-way merges and chains of three requests are left
  out of those runs.
- The one-line run lets all five requesters (three cores, the I/O port and
  maintenance) work on one line at once. It covers three-way merges, chains
  of up to four waiters and rule 22. With one line in the single way, a miss
  never evicts, so evictions come only from an invalidate by address.
- The three-core run has no I/O port and no maintenance. They are checked in
  a separate run with two cores, where any two of the four requesters run at
  once.
- An L1 sends an AMO only from I or S. An owner runs its atomics itself.
- The I/O port and maintenance have one operation each outstanding. An
  operation reaches the bank as it is issued and completes when the bank has
  done it, without the AXI R and B channels. The wait for the B of its
  writes (rule 21) is left to the RTL tests.

It also leaves out:

- more than one transaction at a time per core (a core has at most one
  request, WriteBack or Evict outstanding, across both lines),
- ReadUnique stores with a value in the grant (a ReadUnique grant gives E,
  and the store follows as E to M),
- the second SRSP credit (the FIFO holds one message ahead of the writeback
  slot, which keeps the WriteBack-before-snoop-response order),
- prefetches, flushes, ECC, partition masks and error responses,
- the fill forward from R beats (a grant before install is modelled, whatever
  its data path).

The pipeline model leaves out the data values, the way predictor and its
early read, pLRU (an invalid way is taken first, otherwise the lowest unpinned
way), SRSP operations in the pipeline, the maintenance slot and the response
and tracker credits. The victim compare of the architecture is kept as a
separate switch (``VICTIM_COMPARE``), but in this model it is covered by the
reserved-way compare, because the way is reserved in the cycle its victim is
chosen.

Protocol rules
--------------

These are the decisions the architecture left open. The RTL and the testbench
must follow them.

#. A ReadShared merges only onto a ReadShared miss, and only until the MSHR
   sends its first grant or installs, whichever comes first. The grant type is
   fixed at that point (DataShared to every requester when there is more than
   one, DataUnique otherwise).
#. ReadUnique and CleanUnique never merge. They wait in the chain.
#. A CleanUnique that misses, or whose requester is no longer a sharer, is
   handled as a ReadUnique.
#. The grant type of a snooped ReadShared is decided at P4 and kept, even when
   the owner's reply shows that it no longer holds the line.
#. A snoop response updates the directory when it is processed, not when the
   MSHR completes.
#. A WriteBack or Evict that meets an MSHR or victim entry whose snoop to the
   same core is not yet sent still counts as that core's reply. The snoop is
   sent anyway, and its "I, no data" response only closes it.
#. A WriteBack or Evict that meets an MSHR whose fill is not installed updates
   the MSHR's directory state and line buffer. The install writes the merged
   result.
#. An active MSHR pins the way of its line, a hit waiting for snoops as well
   as a miss waiting for its fill. A miss finds no way while its set is fully
   pinned and waits.
#. A dirty victim entry that a miss of the same line is waiting for hands its
   data to that miss and is freed without a memory write. The line installs as
   L2-dirty. A clean victim entry leaves the miss to read memory.
#. A victim entry with dirty data and no waiting miss writes memory only when
   the write table holds no write of that line.
#. An L1 answers a snoop in I, in a read transient, or with a WriteBack or
   Evict outstanding with "I, no data". A SnpShared to a core in S is a
   protocol error.
#. A request from a core that the directory lists as a holder, other than a
   CleanUnique or an AMO from a sharer, is a protocol error and is asserted
   against in the RTL.
#. The directory may list a core as owner while its UpgradeAck is still in
   flight and its L1 is in S. The testbench's inclusion check must accept this
   (see counterexample 1).
#. P4 treats a hit on a way reserved by a miss in flight as a miss, whether or
   not that way's victim entry has already retired (see counterexample 3).
#. A clean or invalidate by address that finds its line only in a victim
   entry waits until that entry retires, so that dirty data has reached the
   write table before the operation completes (see counterexample 4).
#. A clean by address of a dirty line completes when its write enters the
   write table, which waits for any earlier write of the line. The line stays
   in the L2, clean, with every copy.
#. An invalidate by address completes when the victim entry it opened
   retires. Its way is left empty.
#. An I/O read that misses allocates a way and fills the line, which is
   installed clean with no holder.
#. An I/O full-line write that misses takes a way without reading memory. It
   still waits for a victim entry of its own line and discards that entry's
   data.
#. An AMO from a sharer snoops the requester with SnpInvalidate like every
   other holder before it executes.
#. A maintenance operation or a flush ends only when the write fence of its
   bank has answered, once every write of its line, set or bank that was in
   the write table when the bank finished has had its B. Rules 15 to 17 fix
   when the bank finishes, and the models stop there because they leave out
   the B channel.
#. A ReadShared that is granted from the L2 copy while another ReadShared or
   I/O read of its line waits in the chain gets DataShared, also when no L1
   holds the line, and its core becomes a sharer. The waiting reader then
   needs no snoop of it. A ReadShared answered by its own fill keeps the
   grant of rule 1.

Results
-------

From ``MODEL_THREADS=6 make model`` on this tree. The build machine was shared
with other jobs (load average about 20 on 8 cores), so the times are an upper
bound.

.. list-table::
   :header-rows: 1

   * - run
     - configuration
     - states
     - rules fired
     - time
     - result
   * - ``protocol_2core``
     - 2 cores, 2 lines
     - 206,833
     - 715,354
     - 20 s
     - pass
   * - ``protocol_2core_system``
     - 2 cores, 2 lines, I/O port and maintenance, two requesters active
     - not finished
     -
     - 300 s
     - FAIL (time limit)
   * - ``protocol_3core``
     - 3 cores, 2 lines, two requesters active
     - not finished
     -
     - 300 s
     - FAIL (time limit)
   * - ``protocol_3core_one_line``
     - 3 cores, 1 line, I/O port and maintenance, all five requesters
       active
     - 1,685,067
     - 5,729,695
     - 126 s
     - pass
   * - ``pipeline``
     - 3 cores, 3 lines, 1 set of 2 ways
     - 361,496
     - 904,730
     - 37 s
     - pass

The passing runs cover their whole state space and the liveness checks.
``make model`` fails on this tree, because two runs were stopped by the
five-minute limit, also in a second try with three threads. The same two
binaries were then run alone without the limit, and both found no error:

- ``protocol_2core_system``: 3,037,961 states, 13,847,277 rules fired, 463 s.
  Before rule 22 it had 3,037,497 states and passed in 245 s on a machine at
  the same load. The 464 new states come from rule 22.
- ``protocol_3core``: 2,292,167 states, 9,820,252 rules fired, 383 s, the
  same state count as before rule 22 (199 s then).

The one-line run was added for rule 22. The pipeline model gave the same
state count as before the rule, so its new branch is not reached there.
To see that the one-line run reaches the rule, we made its DataShared branch
an error, which the run reported after 164 states (an AMO miss of core 1 with
ReadShareds of cores 2 and 0 waiting behind it).

Before the cuts, the three-core model without AMOs, I/O and maintenance did
not finish in five minutes. Folding the REQ, SNP and ACK channels alone took
the two-core run with AMOs from 5,546,917 to 206,833 states, and limiting the
active requesters to two took the three-core run from 13,624,023 to 2,292,167
states. With the I/O port and maintenance both active beside two cores, the
two-core run passed 27 million states without finishing, which is why the
system run limits the active requesters as well.

To see that the checks can fail, we removed the completion tracker's hold on
snoops from the protocol model at two cores. The inclusion check then fails
after 923 states, with a SnpInvalidate that overtakes the DataUnique it
follows. Counterexample 4 below comes
from letting a clean by address complete while its line sits in a victim
entry.

Counterexamples
---------------

Each counterexample is kept as a directed test input in ``dv/tests/cases``.

.. list-table::
   :header-rows: 1

   * - test input
     - found by
     - sequence
     - fix
   * - ``model_cex_1.txt``
     - protocol model, inclusion check
     - Two sharers of A. Core 0 sends CleanUnique, core 1 evicts, and the bank
       answers core 0 with UpgradeAck and lists it as owner while core 0 is
       still in S.
     - Not a protocol fault. The inclusion check accepts an owner in S with
       its UpgradeAck in flight (rule 13).
   * - ``model_cex_2.txt``
     - pipeline model with row forwarding removed
     - A snoop completion for A writes the directory row at P4. A ReadShared
       of A issued one read window later has already read the row at P1.
       Without forwarding the ReadShared decides on the old owner.
     - None needed. The run shows that the forwarding rule of the
       architecture is required, and the test keeps it covered.
   * - ``model_cex_3.txt``
     - pipeline model, victim compare alone
     - A miss to A takes the way of B. B has no L1 copies, so its victim entry
       retires at once. A request for B issued one read window after the
       miss has read the old tag at P1, finds no victim entry at P4, and is
       granted on a way now reserved for A. The install of A then drops B
       while the core holds it.
     - Rule 14: P4 also compares the hit way with every way reserved by a
       miss in flight.
   * - ``model_cex_4.txt``
     - protocol model, two cores with the I/O port and maintenance, clean
       allowed to finish on a victim entry
     - An I/O full-line write of A installs A dirty with no holder. A
       ReadShared of B takes the way, so A moves to a dirty victim entry. A
       clean by address of A then finds A absent and completes while memory
       still holds the old data.
     - Rule 15: the clean waits until the victim entry retires.
