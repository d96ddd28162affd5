Coverage, formal checks and sign-off
====================================

Two targets measure how much of the RTL the testbenches reach and prove a
few properties that random simulation misses most easily. ``make coverage``
runs ``scripts/coverage.py`` and ``make formal`` runs ``scripts/formal.py``.
Both fail on anything they cannot decide: a missing tool, a build or test
failure, a line they cannot parse, a time-out or an undecided proof. The
synthesis, layout and gate-level runs of a release are recorded under
Sign-off.

Coverage
--------

The tests of ``dv/tests/cases/coverage_tests.txt`` run on builds made with
``--coverage-line --coverage-user`` and the coverage checkers of the bank
and top benches bound in. Listed known failures are never run, and a
selected test that fails stops the target. Each run writes its own data
file, and ``verilator_coverage --write`` merges them. Only the files under
``rtl/`` are counted, summed over all instances and parameter sets.

``make test`` builds every bench variant that has a selected test in this
way (``run_tests.py --coverage``), so the same build serves both targets and
its runs leave their data under ``build/sim/coverage``. Before it starts, a
build writes a stamp with a hash of ``rtl/``, ``dv/``, the Verilator version
and its options, and every run leaves a result file (PASS or FAIL) beside its
log. ``make coverage`` takes the data of a test only when

- the stamp of its build matches the current tree,
- its result is PASS and its log ends in ``TEST PASSED``,
- its data file ends in a complete point line.

Every other selected test is built and run again, so the target also runs
alone from a clean tree. A run that fails, or leaves no complete data file,
fails the target. ``coverage.py --rerun`` ignores earlier data.
``coverage.py --filter`` runs only the selected tests whose label contains
one of its comma-separated words. Such a run prints the same figures for
its part, but it fails, because the files, cover points and covergroups it
does not reach have no data. The uncovered lines and branches are written to
``build/sim/coverage/uncovered.txt``.

Both scripts delete the generated sources, objects and binary of a build once
its last test has run, and keep the logs, stamps, results and data files. A
top-level coverage build takes about 450 MB while it exists (two precompiled
headers of 137 MB each), and the data file of one top-level test 1.25 MB.
``CL2_KEEP_BUILDS=1`` keeps the builds for debugging.

Verilator 5.052 places the points as follows, and the script counts them
exactly so:

- A line point on every procedural block, ``case`` item and ``else if``
  arm, and on the arms of some ``if`` statements. It lists the source lines
  of the statements it runs.
- A branch point on each arm of every ``if`` (with the implied ``else``) and
  on each arm of every conditional operator, also in continuous
  assignments.
- No point on a continuous assignment without a conditional operator, and no
  toggle points.

A line counts as covered when any point that lists it was hit. A branch
counts as covered when its arm was taken. A file that has procedural code or
a conditional operator must have points, or the target fails.

Exclusions are kept in ``dv/tests/cases/coverage_exclusions.tsv``, one line
or range per row with the text that line must still contain and the reason.
A row whose line no longer reads that text fails the target, so an
exclusion cannot drift onto other code. Both totals must be at least 90%.

The cover points of the test plan are ``cover property`` statements in
``dv/sva/cl2_corner_cov.sv``, bound into every bank of the bank and top
benches in the coverage builds only. The target fails when one of the
points in ``dv/tests/cases/cover_points.tsv`` is never hit.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - cover point
     - case
   * - ``c_wb_cross_snoop``
     - a WriteBack or Evict overtakes a snoop to its core, and its WbAck is
       held until the snoop response
   * - ``c_wb_meets_unsent``, ``c_wb_meets_unsent_victim``
     - a WriteBack or Evict meets a snooping MSHR, or a victim entry, whose
       snoop to its core is decided but not yet sent (the snoop is still
       sent)
   * - ``c_upgrade_backinv``
     - a sharer's CleanUnique finds its line in a victim entry whose
       back-invalidation is running
   * - ``c_io_merge_owned``
     - an I/O partial write hits a line owned by an L1 and snoops the owner
   * - ``c_amo_owned``
     - an AMO hits a line held exclusive by a core and snoops it
   * - ``c_set_all_pinned``
     - a miss finds all 16 ways of its set pinned
   * - ``c_ecc_dirty_victim``
     - a dirty victim is read from the array with a double-bit error
   * - ``c_hit_array``, ``c_hit_early``
     - a new request is granted from the array, or from the predicted way's
       early read (these keep the hit-latency twins from passing vacuously)

Functional coverage
~~~~~~~~~~~~~~~~~~~

The protocol cases are counted by covergroups with plain crosses. Each is
sampled from a checker bound into the unit it watches, in the coverage
builds of the bank and top benches only, and each samples at a port of that
unit or at a signal an existing checker already uses. Where an event at one
point needs context from an earlier one (the snoop a response answers, the
line of a fill in flight), the checker keeps that context itself from the
same ports.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - covergroup
     - bins
   * - ``cg_bank_req_look``
     - bank operation at P4 (the four core requests, I/O read, full-line
       and partial I/O write, prefetch) crossed with what the lookup found:
       hit, miss, victim entry or an MSHR at work on the line
   * - ``cg_bank_req_dir``
     - the same operations on a hit, crossed with the directory entry
       (uncached, shared by others, shared including the requester, owned
       by another core, owned by the requester) and its dirty bit
   * - ``cg_bank_amo``
     - AMO operation (the nine of the A extension and an unsupported code)
       crossed with its size and the line state at its first P4
   * - ``cg_bank_snoop``
     - snoop type crossed with each response and with a WriteBack or Evict
       of the line from the snooped core that reached the bank while the
       snoop was open
   * - ``cg_bank_collide``
     - a new request crossed with the work in flight on its line: a fill, a
       victim entry, a by-address maintenance operation, an I/O write or an
       AMO not yet answered
   * - ``cg_bank_limits``, ``cg_io_limits``, ``cg_port_credit_zero``
     - MSHRs, victim entries, completion trackers and a core's writeback
       slots or response slots all in use, the I/O port's read and write
       address channels held back after initialization, and the last credit
       used on each of the five core channels
   * - ``cg_bank_rsp``, ``cg_bank_fill_err``, ``cg_axm_resp``,
       ``cg_io_resp``
     - response kind crossed with status at the bank, SLVERR and DECERR
       fills by the kind of request that allocated the MSHR, memory
       responses on both R beats and B, and RRESP and BRESP of the I/O port
   * - ``cg_bank_ecc``, ``cg_rmw_ecc``, ``cg_rmw_result``
     - corrected and uncorrectable words on a hit, a victim, an AMO, an I/O
       merge and a scrub, and the status the merge path returns
   * - ``cg_bank_err_event``
     - each event on the bank's error log ports: corrected and
       uncorrectable words from the data array and from the victim RAMs,
       and fill bus errors (protocol errors are an ignore bin, because only
       a non-compliant L1 causes one)
   * - ``cg_io_burst``, ``cg_io_incr``, ``cg_io_wrap``, ``cg_io_id``,
       ``cg_io_strobe``
     - burst type, size, length and start alignment in both directions, a
       4 KB page crossed, an ID reused while a burst with it is open, and
       W beats with no, some or all strobes set
   * - ``cg_mnt_target``, ``cg_bank_mnt_end``
     - maintenance and scrub operation crossed with the state of its line
       at its first P4, and each operation's final status
   * - ``cg_mnt_cmd``, ``cg_mnt_fence``
     - each command and a flush written when idle, while an operation runs
       and while a flush runs, a command before ``STATUS.INIT_DONE``, and a
       write fence of an operation or a flush that met a failed write
   * - ``cg_bank_reset``, ``cg_port_reset``, ``cg_io_reset``,
       ``cg_mnt_reset``, ``cg_axm_reset``, ``cg_pf_reset``,
       ``cg_scrub_reset``
     - a reset in a cycle where the unit was busy: a request at P0, MSHRs,
       victim entries, trackers, open snoops, writeback slots, fills and
       writes of a bank, a core port with open requests or SRSP messages,
       open I/O reads and writes, a maintenance operation or flush, open
       AXI reads and writes, a prefetcher with misses queued for training,
       a stream job open, or lines queued or offered to a bank, and a
       scrubber with a scrub due

The checkers are ``dv/sva/cl2_bank_cov.sv``, ``cl2_bank_mnt_cov.sv``,
``cl2_bank_rmw_cov.sv``, ``cl2_port_cov.sv``, ``cl2_io_cov.sv``,
``cl2_maint_cov.sv``, ``cl2_axi_master_cov.sv``, ``cl2_pf_cov.sv`` and
``cl2_scrub_cov.sv``.
Besides the ports of the units they are bound to, they sample these internal
signals:

- in ``cl2_bank``, the P4 decision inputs ``req_v_p4``, ``req_new_p4``,
  ``req_opcode_p4``, ``req_src_p4``, ``req_io_p4``, ``req_pf_p4``,
  ``hit_p4``, ``hdir_p4``, ``busy_p4`` and ``vic_hit_p4`` of
  ``u_pipe.u_decide``, the pipeline ports ``pipe_p0_alloc``,
  ``pipe_p0_alloc_mshr``, ``pipe_p0_opcode``, ``pipe_p0_src``,
  ``pipe_cap_ecc_v`` and ``pipe_cap_ecc_uncorr`` of ``u_pipe``, the victim
  buffer ports ``vic_valid``, ``vic_line_flat``, ``vic_ecc_v`` and
  ``vic_ecc_uncorr`` of ``u_victim``, ``trk_reserved``,
  ``arb_rsp_avail_flat`` and ``mshr_valid`` of the bank checker, and
  ``u_wbslot.busy_q``,
- in ``cl2_maint``, ``op_busy_q`` and ``flush_busy_q``,
- in ``cl2_prefetch``, ``trn_queue_count``, ``gen_jobs`` and ``iss_count``,
- in ``cl2_scrub``, ``want``.

Verilator 5.052 counts each bin of a covergroup, summed over instances, but
ignores ``binsof``, so ``coverage.py`` reads the ``ignore_bins`` and
``illegal_bins`` of each cross from the covergroup source. A bin that the
protocol or a compliant L1 rules out is declared there with its reason. An
illegal bin that is hit fails the target, as does every other bin that is
neither hit nor listed below with its reason. A listed bin that is hit is
printed, and its row should then be removed. The target prints the number
of bins hit, listed and missed.

Two top-level tests exist for bins the other tests leave out, and both are
checked by the reference model like any other. ``cov_io_shapes`` sends
every burst type with beats of 1, 8, 16, 32 and 64 bytes, 1 to 256 beats and
three start alignments in both directions from four IDs, and the I/O agent
checks each answer against the legality rules of the AXI slave behaviour.
``cov_mnt_states`` writes a command before ``STATUS.INIT_DONE``, every
command and a flush while an operation waits for its write and while a
flush runs, and each operation when idle, and checks which are refused.

The following top-level tests direct the rarer protocol cases, with the
same checks:

- ``spec_pf_meet`` trains a stream of core 0 whose window falls on lines
  with an AMO or an I/O partial write waiting for a slow fill, a clean or a
  victim entry whose memory write is held, or a dirty line that another
  core owns. Each such prefetch must be dropped, which the bank's
  prefetch-issued counter and the memory reads of the line show, while a
  control line of the same window is prefetched.
- ``spec_pf_fill_error`` answers the prefetch fills of a window with
  SLVERR or DECERR on either beat, with a demand load waiting behind one of
  them in every other round.
- ``spec_amo_victim`` sends every AMO operation, both sizes and an unknown
  code to lines in open victim entries, and unknown codes to lines the
  requester owns.
- ``spec_mnt_meet`` sends an AMO, an I/O read, a full-line I/O write or an
  I/O partial write to a line while its clean, or clean and invalidate, is
  held open.
- ``spec_io_merge_ecc`` merges I/O partial writes into lines that hold a
  corrected word.
- ``spec_reset_units`` resets the L2 with AW and W held during a flush, or
  with every B delayed during a clean, and with reads open in both cases.
- ``spec_pf_mix`` is random. Every core runs strides and streams over a few
  pages with its prefetcher on, with stores, evictions and AMOs to the same
  pages, while I/O bursts and cleans by address reach them too. In a
  coverage run on ``b1s4`` only two prefetches reached P4, because a bank
  grants a prefetch only when no other source waits, but AMOs, I/O reads
  and I/O partial writes met cleans of their lines.

A victim entry frees at its last W beat into the AXI master, which takes
two lines ahead of the port, so holding AW and W alone does not keep an
entry open. ``spec_pf_meet``, ``spec_amo_victim`` and ``spec_mnt_meet``
therefore first evict three other dirty lines of the bank with the port
held.

The ``probe_*`` tests load one corner of the bank at a time on the small
geometries. Besides the checks of the model and the L1 agents, each fails
when its corner is seen fewer times than the test sets:

- ``probe_mshr_full`` keeps more misses open than the bank has MSHRs, with
  memory answering after 150 to 400 cycles, while gangs of four or five
  cores send ReadShared to lines no cache holds. It needs cycles with every
  MSHR busy (performance event 8) and DataShared grants with no other
  holder. ``probe_pinned_mshr`` does the same with memory answering after
  100 to 250 cycles and every request in one set of one bank, so misses
  also wait for ways.
- ``probe_wb_race`` has owners in one set write back while other cores
  snoop them and misses back-invalidate them, with snoop answers delayed
  and AWREADY high in 30% and WREADY in 40% of the cycles. It needs snoops
  that meet the core's own WriteBack or Evict, and requests sent while a
  memory write or a snoop of their line is open.
- ``probe_rsp_pressure`` gives every core one RSP credit that returns up to
  12 cycles late, while the I/O master reads and writes the same lines with
  RREADY high in 25% and BREADY in 30% of the cycles. It needs forwarded
  fills (event 5) and answered I/O bursts.
- ``probe_mnt_mix`` runs cleans by address and by way, and now and then a
  flush, under core traffic with slow memory, gangs and I/O bursts.
- ``probe_chain_evict`` sets a line up absent, dirty in the L2 only,
  modified in a core or shared by two. Four cores then request it while the
  other four miss on 18 fresh lines of its set. A quarter of the rounds must
  have a request open while the line's memory write is open or while it is
  read from memory again.

The I/O write-slot tests run on ``b1s4`` and ``b4s4`` (labels ending in
``_b1`` and ``_b4``). They keep lines in the port's write slots in two
ways. Either an older burst of the same AWID waits for a fill that memory
does not answer (ARREADY held low), or core misses take every MSHR of
bank 0 with AR, AW and W of both master ports held. Every line is checked
against an image built from its earlier value and the strobed bytes, by an
I/O read and a core load, besides the model. BVALID and RVALID must keep
their payload until taken. With ``+io_trace=<file>`` the port's outputs
are written out every cycle, so that two builds can be compared (BID,
BRESP and the R fields only matter while their valid is high).

- ``io_slots_full`` fills all 16 slots through the AWID wait, and the four
  slots of bank 0 (all 16 on ``b1s4``) through the loaded bank. The data of
  every waiting line must be taken. The next burst must then stall W with
  at most two of its beats taken, the AW queue must take one or two more
  bursts and no further one, and no B may come. L2 hits of cores 6 and 7
  and I/O reads of lines in the L2 outside the loaded bank must be
  answered meanwhile. After the release, bursts of one AWID must answer
  in AW order.
- ``io_strobe_shapes`` writes lines absent, clean in the L2, modified in an
  L1 or shared by two, with a full line in 32-byte beats and in 8-byte
  beats, a line short of one byte whose lane is strobed in another beat
  that does not carry it, one byte, alternating bytes, a 16-byte beat with
  no strobes, a first beat partial by address and a last one by strobes,
  narrow INCR bursts of every size and WRAP bursts. A written line must be
  in no L1 at the B. A line strobed nowhere must see no snoop, no memory
  read and no change of state. At the end each bank gets single writes of a
  full line and of a line with one byte or one half strobed in turn, so
  that a slot freed by a full line is taken by a partial one.
- ``io_same_line_ids`` sends write A, held by its AWID, and then write B of
  another AWID to one line. B must answer while A waits, a read after A's
  data must return the line unchanged, reads after B's B must return B
  without A, and at the end A lies over B. In the other rounds A and B meet
  at the bank on a line being filled, with a read between them, and every
  byte must end as one of the two orders gives it (disjoint strobes in
  every other such round). Memory must hold the final line after a clean
  and invalidate.
- ``io_w_timing`` sends bursts of eight AWIDs (two of them used twice)
  whose W beats come up to 44 cycles before their AW, with it, 100 to 400
  cycles after it or with gaps of up to 5 cycles, with BREADY low for the
  first 800 cycles of every other round. A W-first burst on an idle port
  must have a beat taken before its AW.
- ``io_slot_owned`` holds a partial or full-line write in its slot while
  cores store to the line, load it or write it back. Those requests must
  be answered from the L2 while the write waits. At its B no L1 may hold
  the line, and the line must hold the write over the cores' data.

Bins not hit
~~~~~~~~~~~~

The ``make coverage`` run of rtl/ tree ``bd85ee6`` hit 712 of the 714 bins
that are neither ignore nor illegal bins. The two others are listed here,
and ``coverage.py`` accepts a bin whose name matches a pattern of the first
column.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - bin
     - reason
   * - ``cg_pf_reset.cp_jobs.busy``
     - No test of the coverage selection resets the L2 while a prefetcher
       job is open. The reset tests with the prefetcher on reached reset
       with it idle in the run of the released tree.
   * - ``cg_pf_reset.cp_requests.busy``
     - As above, for a prefetch request waiting for its bank.

The CI selection is every unit and bank test and the top-level tests of the
small geometries (``b1s4``, ``b2s4``, ``b4s4`` and ``b4s4_noamo_noecc``),
488 tests in 54 builds. Patterns in the selection file match
``bench.test@build``. The 512-set top-level builds add no RTL coverage over
the other benches. The ``make coverage`` run of rtl/ tree ``bd85ee6``
measured 100% of lines and branches (4,769 lines and 1,772 branches) with
the 26 lines of ``dv/tests/cases/coverage_exclusions.tsv`` excluded, and hit
all 10 cover points. The figures without exclusions were not measured for this release.

Note that Verilator measures blocks and branch arms only, with no expression
or toggle coverage, so a full score does not mean that every condition of a
decision was seen both ways.

Formal checks
-------------

The checks are listed in ``dv/formal/checks.tsv`` with their SymbiYosys
file, task, kind and time limit. Yosys reads the RTL with ``read_slang``,
and the harnesses in ``dv/formal/`` use immediate assertions, because
``read_slang`` does not take concurrent properties with implication. Every
asserted property of the bank, AXI master and request-wait harnesses is
also written as concurrent SVA in a bound checker
(``cl2_bank_formal_chk``, ``cl2_axi_master_formal_chk`` and
``cl2_req_wait_chk``, and the ID and W order checks of
``cl2_axi_master_chk``), which the coverage builds bind and run in every
bank and top test. The twins of the two snoop table properties are
``a_pending_sent`` and ``a_entry_answered`` in ``cl2_snoop_chk``, which
every bank and top build binds. A bounded check states its depth, and it
counts only as that.

There are four kinds of check:

- ``prove`` must close, by k-induction or by PDR.
- ``bmc`` must find no failure up to its depth.
- ``reach`` must find its target within its depth. The bit-level BMC engine
  has no cover mode, so a reach task is built with ``CL2_FV_REACH``, which
  turns the targets into negated assertions. The task keeps one of them
  alone and turns every other assertion into an assumption, so the
  counterexample is the witness.
- ``cover`` must reach every cover statement within its depth.

The bank harness runs on the ABC engines (``bmc3`` and ``pdr``), which take
an AIGER model. Its script gives every flop without a reset value a free
start value, maps the memories to flops, sets the x bits of the harness to 0
as the SMT flow does, and turns every x or undriven bit of the RTL into a
free input, which can only add behaviour. Counterexamples of these tasks
are not replayed into a VCD, because the witness of the mapped model does
not match the names ``yosys-smtbmc`` expects. To debug one, we run the same
task with ``smtbmc`` on the unmapped model.

Directory ownership
~~~~~~~~~~~~~~~~~~~

``cl2_dir_fv`` drives ``cl2_bank_decide``, ``cl2_bank_mnt`` and
``cl2_bank_srsp`` with free inputs. It assumes that the directory entry read
at P4 is exclusive (an owner means an empty sharer vector) and that a
response forwarding data to a ReadShared comes from the owner, because a
ReadShared snoops only the owner. It proves that every entry written by a
grant, a maintenance operation or an SRSP message is exclusive, and that a
grant that makes a core the owner finds no other holder. The second
assumption is the assertion ``a_forward_from_owner`` in the simulation
twin. Without either assumption the check fails, so neither is idle.

Core port snoop responses
~~~~~~~~~~~~~~~~~~~~~~~~~

``cl2_srsp_port_fv`` drives one ``cl2_core_adapter`` with four banks and
four sets. The core is free apart from the SRSP credits and beat rules and
may send any snoop response at any time. A bank sends a snoop only into an
empty slot and not again until a snoop response for it has been taken, and
the crossbar takes only a head it has offered, as its registered take does.
The harness keeps its own record of the snoop outstanding at the port per
bank. ``srsp_port_prove`` proves by PDR that

- a bank never has two snoops outstanding at the port,
- nothing leaves toward the banks but WriteBacks, Evicts and answers to
  snoops outstanding at the port (sent in the snoop's cycle or later),
- a kept message leaves in SRSP order with its opcode, tag, ID, bank and
  beats, and an answer with its snoop's line, and its data on bits 0 and
  255 of each beat (a full-width compare did not finish in 20 minutes),
- a kept message is offered from two cycles after its last beat until taken,
- the core holds both SRSP credits again four cycles after its last message
  left, so a dropped message returns its credit.

Tasks ``b1`` and ``b2`` of ``srsp_port.sby`` run the same harness at one and
two banks outside ``checks.tsv``. With the drop rule removed, the record set
a cycle late, an answer passed on with its own address field, or the credit
of a dropped message withheld, the proof fails. In simulation
``cl2_core_adapter_chk`` holds the order, opcode, line, one-snoop-per-bank
and credit-limit properties as concurrent SVA. The offer and credit-return
properties have no simulation twin, and the data is checked there by the
testbench's bank models.

Bank
~~~~

``cl2_bank_hit_fv`` is one bank with ``BANKS`` = 1, ``SETS`` = 2,
``MSHRS`` = 4, ``HAS_ECC`` = 0 and ``HAS_ATOMICS`` = 0. The ways stay at 16,
because their number is a localparam. Two cores are active. The harness
plays the crossbar, which grants only an eligible source in an open read
window, and the cores, which answer their one outstanding snoop with its
tag, send WriteBacks and Evicts of any line, free response slots and WbAck
slots only for messages already sent and acknowledge each grant once. Memory returns two
beats, critical half first, only for an MSHR whose AR was taken. The
maintenance port, the partition masks and the scrubber are tied off.

The hit-latency properties are:

- Every request issued at P0 reaches P4 four cycles later.
- A new request that P4 grants from the data array sends its critical half
  8 cycles after P0, or 7 after an early read of the predicted way, and the
  other half in the next cycle, to its own source and transaction.

This is the bank's share of the unloaded hit in the pipeline table of the
architecture document (P0 in cycle 3, first beat on ``bank_rspd`` in cycle
11, at the core in cycle 12). The harness lets a request wait before its
grant for as long as the bank keeps the read window closed or the source
ineligible, and allows no wait after P0. Because PDR proves the properties
for every reachable state, they hold after any history of misses, fills,
snoops, WriteBacks and stalls the harness allows, and not only within a
depth.

The other bank properties are:

- At most one of the first beat, the second beat, a forwarded fill and an
  AmoResult drives the data port in a cycle.
- Every directory row written is exclusive.
- A snoop goes only to one of the two active cores.
- A pending snoop of a valid snoop table entry is cleared only by its send
  or by a new set-up of the entry, so a WriteBack or Evict that overtakes
  it never cancels it. An entry frees only after every target was sent its
  snoop and answered it. The harness keeps its own record of each entry's
  targets, sends and closing responses, over the four MSHR entries and the
  eight victim entries.
- An MSHR that waits on a predecessor names a valid entry other than
  itself, and no two waiting entries name the same predecessor. A
  retirement wakes at most one entry. Together these mean that every waiter
  is woken exactly once, when its predecessor retires.

The MSHR-chain properties are checked to depth 22 and the others to depth
25. On rtl/ tree ``e8b76bd``, where a WriteBack or Evict that meets a
pending snoop of its core clears the pending bit, ``bank_short`` fails
``snoop_pending_sent`` in step 21, and a BMC run that keeps only
``snoop_entry_answered`` fails it in step 22, so depth 25 reaches the
cancel. Two reach checks show that the depths cover the behaviour. The BMC
engine checks the steps in order, so the first beat of a hit can appear no
earlier than step 23 (a hit needs an earlier miss, its fill and a second
request for the line) and the first wake of a waiting MSHR no earlier than
step 18. Depth 25 checks both beats of the earliest hit, and depth 22
checks the first four steps after the earliest wake. The simulation twin
checks the same chain rules with 32 MSHRs.

Hit latency under contention
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The bound of Worst hit at one bank in the architecture document is proved
in three parts, each on a harness of its own, and the parts are joined by
assume-guarantee reasoning. The boundaries are the ports of
``cl2_bank_arb`` and of the bank's request arbiter (``cl2_req_arb``, as the
crossbar instantiates it for each bank).

``cl2_bank_arb_fv`` holds ``cl2_bank_arb`` and a directory repair queue
(``cl2_bank_fix``). Only the ports that the crossbar, the pipeline and the
repair queue tie together are connected. Every other input is left open,
and the script turns it into a free input in every cycle: MSHR work and
MSHR valid bits, installs, SRSP messages, response and WbAck slots
returned, forwarded fills, free MSHRs and tracker entries, and the
maintenance offer. Three rules are taken from the bank:

- A request enters P0 only in the cycle after an open request slot, from a
  source that was eligible in that slot. Whether a grant is made, its
  source and its merge-path flag are free.
- ``pipe_p0_drop`` is ``arb_pick_valid`` and ``xbar_req_valid``, as in
  ``cl2_bank_pipe``.
- ``init_done`` rises once and stays high.

The repair queue is fed from the reads that entered P0. A push
(``fix_push``, free) may come only 7 or 8 cycles after a request, replay or
send entered P0 and never in two cycles in a row, as the first beats on the
data port do. A maintenance operation never pushes.

Its property ``arb_open_gap`` is that ``bank_req_open`` is low for at most
34 cycles in a row while some source is eligible. It is proved by
k-induction at depth 50 without helper invariants. A path of 50 cycles on
which the run counter passes 34 has to hold the cycle the run started, so
the induction step never starts from a counter value that the arbiter state
cannot explain. ``bank_arb_reach`` reaches a closed run of 33 cycles, so the
bound of 34 is at most one cycle above what the arbiter can do. No constant
that ``cl2_bank_arb``
uses depends on ``BANKS``, ``SETS`` or the bank's ``MSHRS``, so the
property holds for every geometry. The depth has to exceed the longest
closed run, so an arbiter change that lengthens the runs needs a larger
depth, and until it gets one the check fails rather than passes.
``arb_open_gap`` assumes no push, because an uncorrectable grant closes the
read windows on purpose. ``bank_arb_fix_room`` proves by k-induction at
depth 30 that, with every read allowed to push, a push never meets a full
queue unless a repair leaves in that cycle, and that the queue entries stay
packed.

``cl2_req_wait_fv`` holds ``cl2_req_arb`` with two cores presenting one head
each at its ``req_valid`` input, and sources 2 to 9 idle. A head stays in
view until its grant, the adapter still shows it in the P0 cycle, and the
next head may appear in the cycle after. The age order between the two
heads is free in every cycle, which covers any order of pool allocation.
``bank_req_open`` and ``bank_src_ok`` are free inputs under one assumption,
``arb_open_gap`` written with the same counter on the same two ports. The
solver chooses one core and one of its heads that comes into view while
the core is eligible, and follows it while ``bank_src_ok`` of that core
stays high. The properties are:

- A followed head sees at most two grants to the other core.
- A followed head reaches P0 at most 105 cycles after it came into view.

Two helper invariants are proved with them: a followed head has seen at
most three request slots, and its age is at most the slots it has seen
times 35 plus the closed run in progress. PDR proves all four.

``cl2_bank_load_fv`` is the bank harness of the hit-latency proof with the
maintenance port free: any operation from ``CL2_MOP_CLEAN_ADDR`` to
``CL2_MOP_SCRUB_WAY``, of any line, set and way, offered in any cycle and
held until ``bank_mnt_take``. ``HAS_ECC`` is 0, so the scrubber is not
built, and its operations arrive on the maintenance port as
``CL2_MOP_SCRUB_WAY`` instead. The crossbar and the environment are those
of the bank harness above, and its properties are the hit-latency
properties listed there, from P0 to both beats. PDR proves them in every
reachable state (``bank_load_prove``, run in CI). ``bank_load_reach`` shows
a maintenance operation taken while a hit waits for its first beat, so the
free port does meet hits in flight.

``HAS_ATOMICS`` is 0 in that check, so the bank refuses AMOs at P4 and they
never enter the merge path. Two checks outside CI build the same harness
with ``HAS_ATOMICS`` = 1, where either core's AMOs are performed at the
bank and send their AmoResult on the data port:

- ``bank_load_amo_short`` checks the hit-latency properties to depth 40.
- ``bank_load_amo_reach`` shows that an AmoResult is sent, first in step
  25, so the bounded check includes traces with AMOs performed at the bank.

PDR on the same build (task ``prove_amo`` of ``bank_load.sby``) proved six of
the seven assertions but left ``hit_first_beat`` open after 2 h 10 min. It
is not listed in ``checks.tsv``, and with AMOs built the bound from P0 to
the first beat is bounded at depth 40.

The parts compose as follows:

- The arbiter part assumes nothing of the rest of the bank beyond the three
  rules, and ``cl2_bank`` with ``cl2_xbar`` keeps them by construction (the
  grant of ``cl2_req_arb`` is registered from ``req_open`` and ``src_ok``).
  ``arb_open_gap`` therefore holds in every reachable state of the bank.
- The wait part assumes only ``arb_open_gap``. Every trace of the bank
  satisfies it, so the wait bound holds in the bank as well.
- The crossbar of the P0 part grants any eligible source in any open slot,
  which includes every grant ``cl2_req_arb`` can make, and its properties
  hold from every P0 of every reachable state.
- No part assumes a property of a later part, so the reasoning is not
  circular. The wait to P0 (105 cycles) and P0 to the first beat (8 cycles)
  add up to the bound of 113.

The bound holds under these assumptions:

- The followed request's source is eligible (``bank_src_ok``, which needs a
  free MSHR, a tracker entry and a response slot) in every cycle from the
  one its head comes into view to its grant. A request whose source loses
  eligibility is not followed. How long a source waits to become eligible
  depends on memory, snoop responses, CompAcks and the L1's slot frees,
  none of which the bank bounds, and the harnesses place no bound on them.
- P4 grants the request from the data array. A request that misses,
  replays or has to snoop another core is not a hit and is not followed
  past P4.
- Only cores 0 and 1 send requests. The I/O port and the prefetcher stay
  idle, and the partition masks are tied off.
- The bank is built with ``SETS`` = 2, ``MSHRS`` = 4 and ``HAS_ECC`` = 0.
  Scrub operations therefore reach the bank on the maintenance port as
  ``CL2_MOP_SCRUB_WAY`` instead of through ``cl2_scrub``.
- The cores and memory keep the rules of the bank harness described under
  Bank (snoops answered with their tag, slots freed only for messages
  already sent, each grant acknowledged once, R beats only for a taken AR).

The bank harness reads ``dec_data``, ``early_use_p4``, ``v_p4`` and
``new_p4`` of ``u_bank.u_pipe``, as the hit-latency proof does. The
arbiter harness uses only the ports listed above, and nothing in it
depends on the cycle in which ``bank_req_open`` or ``bank_mnt_take`` is
computed. After a change to either, the checks are run again with
``python3 scripts/formal.py --filter bank_arb``, ``--filter req_wait`` and
``--filter bank_load``, and with ``--all`` for the checks with AMOs.

The end-to-end twin is ``cl2_hit_wait_chk``, bound into ``cl2_top`` with
one instance per bank and run by every top-level test. It follows every
head of the nine rotating sources from the cycle it comes into view, with
its source eligible, and drops it as the proof does. At P4 it reads
``dec_data`` and ``new_p4`` of the bank's pipeline, and a followed request
granted from the data array must send its first beat within 603 cycles of
coming into view (Worst hit at one bank in the architecture document, with
nine sources). It also checks that a followed head is granted within 595
cycles. Run with ``+hit_wait_report``, it prints the number of hits it
followed and the longest of them.

The other twins are ``a_req_slot_gap`` in ``cl2_bank_formal_chk``, which
every bank and top coverage test runs, and ``cl2_req_wait_chk``, bound
into every ``cl2_req_arb`` of the top coverage builds. The latter checks
the wait rules and both helper invariants for all nine rotating sources,
with 2(*n* - 1) = 16 grants to others, 17 request slots and a wait of
17 x 35 cycles. The P0-to-beat part has its twins in ``a_hit_first_beat``
and ``a_early_first_beat``.

AXI master
~~~~~~~~~~

``cl2_axi_master_fv`` is one AXI master with both banks. The banks hold AR
and AW until taken, keep one read per MSHR and send two W beats per AW.
Memory answers only outstanding IDs, with two R beats per read in any
interleaving between IDs, and a B only after the last W beat of its write.
The solver picks one bank, MSHR and line, and no other MSHR reads that line.
Every read of that MSHR is followed. The properties are:

- No read ID and no write ID is reused while it is outstanding, and no W
  beat goes out ahead of its AW.
- The read leaves on the port exactly once, with its line and critical half,
  and only after every write to its line taken from a bank no later than the
  read has its B.
- Its two R beats reach that bank and MSHR, each one cycle after the port
  beat, with the right half and last flag, and nothing else reaches that
  MSHR.

The write fence inputs are free. The maintenance side opens a fence with a
scope, closes it once but never in the cycle of an open, and opens it again
only after done. The solver picks a bank and a line that only that bank
writes. When the line is in the scope, the fence records the writes to the
line that the bank handed over up to the cycle after the close, and the
properties are:

- Done comes only for a closed fence.
- Done comes only after each recorded write has its B on the port.

These and the read properties are checked to depth 11 with ``smtbmc``, and
a cover check shows a fence that recorded a write answering within that
depth. The simulation twin follows every write of every bank in take order
and checks the same rule for all of them, together with the order itself
(each port AW carries the line of the oldest write taken from a bank).

Results
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 34 36

   * - check
     - CI
     - result
     - build
   * - ``dir_exclusive``
     - yes
     - proved, k-induction depth 3, 0.8 s
     - ``cl2_bank_decide`` with AMOs, ``cl2_bank_mnt``, ``cl2_bank_srsp``
   * - ``bank_load_prove``
     - yes
     - proved by PDR, 3 min 37 s
     - bank harness with the maintenance port free
   * - ``bank_short``
     - yes
     - bounded, depth 25, 4 min 32 s
     - bank harness
   * - ``bank_chain_short``
     - yes
     - bounded, depth 22, 2 min 34 s
     - bank harness
   * - ``bank_hit_reach``
     - yes
     - first beat of a hit in step 23, 2 min 18 s
     - bank harness
   * - ``bank_wake_reach``
     - yes
     - first wake in step 18, 1 min 46 s
     - bank harness
   * - ``bank_load_reach``
     - yes
     - maintenance take during a hit in step 20, 1 min 51 s
     - bank harness with the maintenance port free
   * - ``axi_master_short``
     - yes
     - bounded, depth 11, 5 min 4 s
     - two banks, 64 IDs
   * - ``axi_fence_cover``
     - yes
     - answered fence in step 10, 2 min 7 s
     - two banks, 64 IDs
   * - ``bank_arb_gap``
     - yes
     - proved, k-induction depth 50, 2 min 35 s
     - ``cl2_bank_arb``
   * - ``bank_arb_reach``
     - yes
     - closed run of 33 cycles in step 42, 34.4 s
     - ``cl2_bank_arb``
   * - ``bank_arb_fix_room``
     - yes
     - proved, k-induction depth 30, 30.1 s
     - ``cl2_bank_arb``
   * - ``req_wait_prove``
     - yes
     - proved by PDR, 2.4 s
     - ``cl2_req_arb`` with two heads
   * - ``bank_load_amo_short``
     - no
     - bounded, depth 40, 15 min 26 s
     - bank harness with the maintenance port free and AMOs
   * - ``bank_load_amo_reach``
     - no
     - AmoResult in step 25, 4 min 3 s
     - bank harness with the maintenance port free and AMOs
   * - ``bank_hit_prove``
     - yes
     - proved by PDR, 3 min 18 s
     - bank harness
   * - ``bank_hit_prove_m32``
     - no
     - proved by PDR, 9 min 13 s
     - bank harness with ``MSHRS`` = 32
   * - ``srsp_port_prove``
     - yes
     - proved by PDR, 5 min 26 s
     - ``cl2_core_adapter``, four banks

The 15 CI rows gave these results in the ``.ci/run`` of rtl/ tree
``bd85ee6`` (863 s on three slots), and the times are the wall-clock times
of that run. About 1.5 min of CPU of every bank check goes into building
the gate-level model. ``arb_open_gap`` fails with a limit of 33, so 34 is
the exact figure.

The three rows outside CI are not part of these runs, and their results
come from earlier trees. ``python3 scripts/formal.py --all`` also runs
these rows.

Every top-level test runs the twin ``cl2_hit_wait_chk`` with its bound of 603
cycles, and the ``make test`` run of ``ce028dc`` passed every top-level test
with it apart from the four listed known failures.

Open points:

- The data-port, directory, snoop and MSHR-chain properties of the bank are
  bounded. In trials with an earlier form of the script, PDR closed the
  data-port property after 18 minutes, left the directory and snoop
  properties open after 34 minutes and the chain rules after 12 minutes.
  On rtl/ tree ``9ce6ed3``, PDR on the two snoop table properties alone
  was still at frame 6 when we stopped it after 31 minutes.
- The bank is checked with two sets, without ECC, and with four MSHRs
  except for the hit-latency proof with 32 MSHRs outside CI. AMOs are
  built only in the two hit-latency checks with AMOs outside CI, and there
  the first beat is bounded at depth 40.
  Built with ``HAS_ECC`` = 1 the data array and line buffers stay in the
  model, because the double-bit flag feeds control, and the first steps
  already take minutes.
- The hit wait is proved only for a request whose source stays eligible,
  at two cores. At nine sources the bound of 603 cycles is checked only in
  simulation, by ``cl2_hit_wait_chk``. The wait for eligibility needs bounds
  on memory, snoop responses and CompAcks, and the loaded-hit budget of 96
  cycles at nine sources is not bounded formally.
- The AXI master checks are bounded. ``bmc3`` gets no further than step 7
  on this harness within 10 minutes, so it stays on ``smtbmc``.
- The crossbar has no formal check yet.

Test plan
---------

Each bench lists its tests in its own ``tests.txt``, one row per test with
the name, a build of ``builds.txt`` and the plusargs. A row that fails on
the current RTL is listed as a known failure together with the text of the
failure it expects, for example
``xfail "loaded hits over 96 cycles" loaded_hit_io_write full ...``.
``run_tests.py`` counts it as expected only when the run fails with that
text in its ``TEST FAILED`` line. If the row passes, or fails in any other
way (a data error, an assertion, the watchdog or its build), the run fails.

The loaded-hit tests below run the stream of ``loaded_hit``. Eight cores
read lines of bank 0 that an anchor core holds in S, each keeping requests
queued while it holds a REQ credit, and every line is evicted after its
grant. A grant counts as a hit when no fill of its line is in flight between
its REQ and its first beat. Each test runs on three fixed seeds (three rows
of ``dv/top/tests.txt``) and prints its maxima and the number of hits over
each bound. A hit over its bound fails the test only after ``env.finish()``
has checked inclusion, read every line back against the model and run the
model's final check, so the listed rows still check data and inclusion.

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - test
     - build
     - load and checks
   * - ``loaded_hit_io_write``
     - full
     - The I/O master keeps ARVALID and AWVALID high, with one-line reads and
       with full-line and one-beat partial writes of the stream's lines,
       over 16 IDs each. Every core hit, I/O read and I/O write is held to
       96 cycles, and hits that meet an I/O write of their line are not set
       apart. An I/O read counts from its first ARVALID cycle to its first
       R beat, and a write from its first AWVALID cycle to its B. The three
       maxima are printed apart, each with the address and port times of
       its worst case, and a worst case over 96 cycles also prints its
       trail.
   * - ``loaded_hit_flush``
     - b4s4
     - Three full flushes walk the banks one after the other, and the hits
       from the first command to the end of the last flush are checked in
       two classes (below). One flush of the 512-set build takes about
       250,000 cycles, about ten minutes of simulation, so the rows run on
       ``b4s4`` with 48 stream lines.
   * - ``spec_loaded_hit_scrub``
     - b4s4
     - The scrubber runs with ``SCRUB_INTERVAL`` at 16, hits in two
       classes.
   * - ``spec_loaded_hit_shared``
     - b4s4
     - Every 20 cycles one core stores to a stream line and writes it back,
       hits in two classes. Each class must hold at least one hit.
   * - ``hot_line``
     - b4s4
     - Nine sources on four lines of one bank (below).

On rtl/ tree ``bd85ee6`` every row of these four tests fails on its bound
alone. Its end checks pass, and it is listed as a known failure. A cell
gives the longest latency in cycles of its class and, in parentheses, how
many of the class took over 96 cycles (``make test`` in the ``.ci/run``
under CI run below).

.. list-table::
   :header-rows: 1
   :widths: 26 10 16 16 16 16

   * - test
     - seed
     - core hits without line work
     - core hits with line work
     - I/O reads
     - I/O writes
   * - ``loaded_hit_io_write``
     - 153
     - 143 (27 of 1668)
     - counted in the first column
     - 218 (99 of 99)
     - 416 (98 of 98)
   * - ``loaded_hit_io_write``
     - 1153
     - 128 (25 of 1683)
     - counted in the first column
     - 196 (96 of 96)
     - 428 (96 of 96)
   * - ``loaded_hit_io_write``
     - 2153
     - 128 (27 of 1675)
     - counted in the first column
     - 184 (97 of 97)
     - 441 (96 of 96)
   * - ``loaded_hit_flush``
     - 154
     - 725 (581 of 1409)
     - 665 (90 of 96)
     - none
     - none
   * - ``loaded_hit_flush``
     - 1154
     - 1171 (565 of 1385)
     - 973 (114 of 120)
     - none
     - none
   * - ``loaded_hit_flush``
     - 2154
     - 974 (614 of 1558)
     - 586 (90 of 93)
     - none
     - none
   * - ``spec_loaded_hit_scrub``
     - 162
     - 120 (6 of 1511)
     - no such hit
     - none
     - none
   * - ``spec_loaded_hit_scrub``
     - 1162
     - 106 (4 of 1495)
     - no such hit
     - none
     - none
   * - ``spec_loaded_hit_scrub``
     - 2162
     - 171 (5 of 1505)
     - no such hit
     - none
     - none
   * - ``spec_loaded_hit_shared``
     - 166
     - 101 (1 of 1496)
     - 165 (107 of 229)
     - none
     - none
   * - ``spec_loaded_hit_shared``
     - 1166
     - 147 (5 of 1430)
     - 195 (140 of 265)
     - none
     - none
   * - ``spec_loaded_hit_shared``
     - 2166
     - 103 (1 of 1481)
     - 174 (113 of 242)
     - none
     - none

Hits that meet work on their line
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In ``loaded_hit_flush``, ``spec_loaded_hit_scrub`` and
``spec_loaded_hit_shared`` a hit is classed from the ports alone. It meets a
snoop or a maintenance operation of its line when, from its REQ to its first
beat, the line is snooped at any core port or its AW is taken on a memory
port. A flush or a clean reaches a line that an L1 holds with a
back-invalidation, and a dirty line with a memory write, so both are seen.

- Hits that meet neither are held to 96 cycles.
- The others are held to ``+met_bound`` (96 unless given), which is set to
  the figure that the architecture document derives for a hit that meets a
  snoop or maintenance operation of its line.

Note that a scrub with no error, and a flush step on a clean line that no
L1 holds, leave nothing at the ports. A hit that such an operation delays
is therefore held to 96 cycles, as the loaded-hit budget requires. In the
scrub test the anchors hold every stream line in S and readers need no
snoop, so nearly all hits fall in the first class.

Hot lines
~~~~~~~~~

``hot_line`` puts the eight cores and the I/O master on four lines of bank
0, two in each of sets 0 and 1, so requests meet both in the line's chain
and in the set. Cores load, store (ReadUnique, or CleanUnique from S),
write back or evict, and send AMOs. They answer a fifth of their SnpShared
with SnpRespI. The I/O master sends one-line reads, full-line writes and
one-beat partial writes, with up to four bursts queued. We run it on
``b4s4``, because four lines use two sets and the 512-set build would add
only build and run time.

The model checks every answer and ``cl2_hit_wait_chk`` every followed wait.
The test prints the latency of every core request and I/O burst and the
longest of each kind, and fails when a kind of operation is missing
(ReadShared, ReadUnique, CleanUnique, AMO, WriteBack, Evict, I/O read, full
or partial I/O write). Nearly every request on these lines meets a snoop, so
the latencies are not held to the loaded-hit target.

The three rows pass on the current RTL (``run_tests.py --jobs 1 --filter
top.hot_line``). Each takes about 12,000 cycles. The longest latencies in
cycles were:

.. list-table::
   :header-rows: 1
   :widths: 10 12 12 12 10 12 16 16

   * - seed
     - ReadShared
     - ReadUnique
     - CleanUnique
     - AMO
     - I/O read
     - I/O full-line write
     - I/O partial write
   * - 211
     - 389
     - 382
     - 398
     - 365
     - 444
     - 1524
     - 1373
   * - 212
     - 384
     - 371
     - 366
     - 400
     - 368
     - 1611
     - 1508
   * - 213
     - 469
     - 434
     - 383
     - 444
     - 424
     - 1329
     - 1605

Run with ``+hit_wait_report`` on the same seeds, the twin of bank 0
followed 25, 14 and 21 hits, the longest 15 cycles from view to first
beat. The rows leave the option out, because its report is printed after
the pass line, which the test runner reads as the last line of the log.

ReadShared answered DataShared without another copy
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A ReadShared granted while another ReadShared of its line waits in the
line's chain at the bank gets DataShared even when no L1 holds the line, and
its core becomes a sharer. The model cannot see the chain, so it accepts a
DataShared to a ReadShared that finds no other copy when, at the grant,
either of these holds:

- Another core has a ReadShared of the line sent and not yet answered. This
  also covers the first grant of a merged fill.
- Another core gave up a copy since the REQ (WriteBack or Evict sent, WbAck,
  SnpRespI), still waits for a WbAck, or was snooped for the line since the
  REQ. This covers an owner that answers SnpShared with SnpRespI and a
  release that the bank takes after the request.

Any other such DataShared is a model error. Every other check of a grant is
unchanged. The ``MODEL races`` line prints how many grants fell under each
case.

Sign-off
--------

A release is signed off on one rtl/ tree. This section gives what was run
on which tree. A figure from an earlier tree is marked with its tree, and a
run that was not made is named as such. The make targets below run outside
CI and need the OpenROAD flow scripts (``FLOW_HOME``) with the ASAP7
platform.

Synthesis
~~~~~~~~~

``make synth`` synthesizes each distinct unit once with the stock flow,
joins the netlists under the top-level glue and times the result at the
slow corner before placement, with an ideal clock and ``syn/cl2.sdc``
(every port given 40% of the cycle). The reset synchronizer is disabled
there, and its release is timed by ``bash syn/flow.sh reset`` (see Layout).
Every path from an input to an output of ``cl2_top`` fails the run unless
the SDC lists it. The list is empty, because every APB output is a flop
or a gate of flops and the synchronized reset. ``UNITS`` names units to
synthesize and time alone. The units have not been joined and timed as one
design on a current tree. The table gives each unit alone at the full
geometry (4 banks, 512 sets), per instance.

=====================  =========  =========  =======  ======  ===========  ==========
module                 instances  cells      flops    macros  worst setup  rtl/ tree
=====================  =========  =========  =======  ======  ===========  ==========
``cl2_bank``           4          841,132    112,996  636     -287 ps      ``bd85ee6``
``cl2_io_port``        1          148,278    29,267   16      -28 ps       ``8acc373``
``cl2_axi_master``     2          52,368     4,657    0       +110 ps      ``ca1da2c``
``cl2_prefetch``       1          47,198     7,780    0       +146 ps      ``ca1da2c``
``cl2_regs``           1          43,782     5,193    0       +196 ps      ``63e2a2a``
``cl2_xbar``           1          32,094     1,800    0       +222 ps      ``ca1da2c``
``cl2_core_adapter``   8          32,585     5,861    24      +120 ps      ``e8b76bd``
=====================  =========  =========  =======  ======  ===========  ==========

``cl2_bank``, ``cl2_regs`` and ``cl2_core_adapter`` are this release's
versions. ``make synth UNITS=cl2_bank`` ran in 13 minutes on rtl/ tree
``bd85ee6``. The worst slack is -287 ps and the TNS -13.5 ns:

- The line fields of the MSHR table miss by up to 287 ps from
  ``xbar_req_valid`` (12 levels after the input's 40% of the cycle).
- The arbiter's ``bank_src_ok`` and ``free_one_q`` miss by up to 208 ps
  from the joined-requester table of ``cl2_mshr_join``.
- ``fwd_dir_p4`` of ``cl2_bank_srsp`` misses by up to 142 ps, from the P4
  way of ``cl2_pipe_lookup`` through the P4 directory write forwarded into
  the P3 row.
- The worst endpoint in ``cl2_snoop`` has +90 ps.

The same run on rtl/ tree ``bf5bac2``, which differs only in the snoop
pick, gave 847,924 cells and -208 ps (TNS -5.4 ns), with the arbiter paths
first, ``fwd_dir_p4`` at -144 ps and no MSHR table path among the 20 worst
endpoints. Its 4-bank,
32-set form (``BANKS=4 SETS=32 bash syn/flow.sh synth cl2_bank``, 10
minutes) gave -161 ps.

The I/O port of this release splits its write half into a control and two
slot buffers and has not been synthesized at the full geometry. On rtl/
tree ``8acc373`` all 20 failing endpoints of ``cl2_io_port`` (TNS -341 ps) are reached from
the R sequencer's pick through the chosen head slot to the read pools'
``slot_busy`` (19 levels), mostly through one net that is not buffered
before placement. No input of the I/O port reaches an output in the same
cycle. ``axm_r_valid``, ``axm_r_err`` and ``axm_r_mshr`` of the AXI master
reach ``bank_rspd_valid`` in the same cycle (the second beat of a forwarded
fill), which keeps the first R beat 3 cycles from the core.

``make place`` (the full-size bank placed and timed with placement
parasitics) has not been run.

Layout
~~~~~~

The two-bank build (``BANKS`` = 2, ``SETS`` = 128) is about 628,000 cells,
far past what one 24 GiB machine routes. ``make pnr`` therefore lays it out
entry by entry from the list in ``syn/flow.sh``, each entry with the
parameters its parent passes in that build, and from one ``syn/config.mk``
and ``syn/cl2.sdc``. Each entry is taken through the stock flow to the end
of detailed routing, the routed nets are extracted, and the design is timed
at WC and BC with the clock tree built. An entry passes with

- every net routed,
- no router DRC violation,
- no slew or capacitance violation on the extracted nets,
- no negative setup or hold slack at WC or BC,
- complete constraints (every port delayed and every endpoint clocked),
- the run made on the current rtl/ tree.

The summary covers the whole list, so an entry that was not run fails.
``bash syn/flow.sh signoff`` reads finished layouts again, and ``bash
syn/flow.sh size`` synthesizes entries at their layout parameters and
fails on one past 40,000 cells.

We split the build as follows:

- The bank and the I/O port are laid out by their sub-units. The bank's
  pipeline (40,310 cells whole), MSHR file (57,694) and the I/O port's
  write half (45,165) are split once more by theirs.
- ``cl2_io_wr`` holds only the wires between its control ``cl2_io_wctl``
  (6,280 cells) and one slot buffer ``cl2_io_wbuf`` per bank (21,247 cells
  for 8 slots). One buffer for all 16 slots was 43,362 cells.
- The read half ``cl2_io_rd`` is laid out by its slot table
  ``cl2_io_rslot``, sequencer ``cl2_io_rseq`` and data buffer
  ``cl2_io_rdata``, with 16 read bursts instead of 64. Every burst looks up
  its head slot in parallel, and the whole read half at full size did not
  finish synthesis in 37 minutes.
- The line buffers ``u_lbb_lo`` and ``u_lbb_hi`` share the ``bank_lbb``
  entry, and the slot buffers of the two banks share ``cl2_io_wbuf``. The
  address and write-data queues are laid out whole in ``cl2_io_queue``.
- The other entries are laid out whole at their sizes from ``syn/flow.sh
  size``, all under 40,000 cells (the largest is ``cl2_prefetch`` with
  39,578).
- Floorplan and repair settings of single entries (pin-bound units, the
  data array command die, the prefetch-use macro, hold-bound units) are in
  ``syn/config.mk``, each with its reason.

The logic that a split parent holds between its sub-units is not laid out:

- in ``cl2_bank``, the configuration registers, request opcode mapping and
  AMO checks, line-buffer port selection and read registers, error and
  event selection, the scrubber's share of the maintenance port and the
  maintenance status,
- in ``cl2_bank_pipe``, the P0 to P4 stage registers, tag initialization,
  lines waiting for a directory repair, row write data and the outcomes
  sent to the other bank units,
- in ``cl2_mshr``, the entry state and its update, free-entry choice,
  requester kinds, retirement and the work offered to the arbiter,
- in ``cl2_io_port``, the queue control, per-bank request heads and
  response slot counters.

The table has one row per entry of the list with its latest attempt. Cells
leave out taps and fillers, and slack is in ps. A row holds for the rtl/
tree it names, and ``make pnr`` counts it only after a run on the current
tree, ``bd85ee6``. Of the laid-out units, only ``cl2_snoop``,
``cl2_bank_srsp`` and ``cl2_pipe_outcome`` changed from ``e8b76bd`` to
``bd85ee6``, besides the glue of ``cl2_bank_pipe`` and ``cl2_bank``, which is
not laid out, and only ``cl2_bank_decide`` and the core adapter from
``477198c`` to ``e8b76bd``. The units of the other rows with figures, the
modules below them and ``rtl/include`` have not changed since the trees
those rows name. Every row with figures has every net routed and no slew or
capacitance violation. Macros are 12 for ``cl2_core_adapter`` and
``cl2_wbslot``, two for ``cl2_snoop``, one for ``cl2_bank_pfuse`` and none
elsewhere. ``cl2_bank_match`` ran on the tree of its own change,
``2005fa3``, and has not changed since.

====================  ========  =========  ======  ========  =======  ========  =======  ===  ===========================
entry                 attempts  rtl/ tree  cells   setup WC  hold WC  setup BC  hold BC  DRC  result
====================  ========  =========  ======  ========  =======  ========  =======  ===  ===========================
``cl2_regs``          1         db6f3ca    30,687  112.9     63.3     228.4     6.3      0    pass
``cl2_prefetch``      0                                                                       not run
``cl2_xbar``          1         ce028dc    27,287  -3.5      21.4     179.5     9.2      0    fail
``cl2_axi_master``    1         db6f3ca                                                       stopped in routing (memory)
``cl2_core_adapter``  4         e8b76bd    27,163  45.6      65.9     549.6     17.7     0    pass
``cl2_bank_config``   1         6f9bf55                                                       stopped in CTS (hold)
``cl2_bank_request``  1         6f9bf55    132     40.1      62.8     205.8     31.9     0    pass
``cl2_bank_buffer``   1         6f9bf55                                                       stopped in pin placement
``cl2_bank_collect``  1         6f9bf55    571     50.6      61.9     212.9     31.0     0    pass
``cl2_bank_status``   1         6f9bf55    729     270.8     65.6     312.5     11.7     0    pass
``cl2_pipe_init``     1         6f9bf55    73      799.7     79.5     934.8     7.2      0    pass
``cl2_pipe_issue``    1         6f9bf55                                                       stopped in CTS (hold)
``cl2_pipe_lookup``   0                                                                       not run
``cl2_pipe_repair``   1         6f9bf55    1,268   9.1       122.6    192.8     16.2     0    pass
``cl2_pipe_write``    1         6f9bf55                                                       stopped in pin placement
``cl2_pipe_outcome``  2         bd85ee6    630     48.5      63.7     201.6     31.2     0    pass
``cl2_pipe_respond``  1         6f9bf55                                                       stopped in CTS (placement)
``cl2_bank_rows``     0                                                                       not run
``cl2_bank_match``    2         2005fa3                                                       stopped in routing (memory)
``cl2_bank_dcmd``     5         477198c    1,824   5.5       64.3     95.1      9.9      0    pass
``cl2_bank_decide``   4         ee2512d    365     8.9       40.8     187.1     20.6     0    pass
``cl2_bank_lbuf``     2         ce028dc    12,378  10.0      40.2     171.6     6.7      0    pass
``cl2_bank_mnt``      1         db6f3ca    356     20.2      47.2     199.0     9.3      0    pass
``cl2_bank_srsp``     9         bd85ee6    2,501   52.3      73.2     215.1     7.6      0    pass
``cl2_plru``          2         60f153a    221     9.8       66.5     191.9     33.3     0    pass
``cl2_bank_pfuse``    2         ce028dc    498     354.1     65.7     591.8     18.9     0    pass
``cl2_mshr_table``    0                                                                       not run
``cl2_mshr_join``     0                                                                       not run
``cl2_mshr_fwd``      1         ce028dc                                                       stopped in pin placement
``cl2_mshr_ar``       1         ce028dc                                                       stopped in pin placement
``cl2_mshr_wake``     0                                                                       not run
``cl2_snoop``         5         bd85ee6    19,553  0.2       40.0     138.2     5.1      0    pass
``cl2_data_array``    0                                                                       not run
``cl2_victim``        0                                                                       not run
``cl2_wbslot``        3         6f9bf55    9,408   110.5     65.8     234.8     14.9     0    pass
``cl2_bank_mrg``      0                                                                       not run
``cl2_bank_arb``      1         6f9bf55                                                       stopped in global routing
``cl2_bank_fix``      2         db6f3ca    1,967   578.1     65.4     833.2     8.0      0    pass
``cl2_bank_rsp``      1         6f9bf55    8,470   8.8       40.1     170.9     6.4      0    pass
``cl2_ctrack``        1         6f9bf55    11,473  -342.7    82.7     20.0      5.0      0    fail
``cl2_bank_events``   2         ce028dc    2,261   259.8     76.4     681.0     10.6     0    pass
``cl2_scrub``         1         db6f3ca    711     104.4     39.8     239.2     6.8      0    pass
``bank_lba``          0                                                                       not run
``bank_lbb``          0                                                                       not run
``cl2_io_queue``      1         6f9bf55    5,369   135.3     72.4     250.8     5.9      0    pass
``cl2_io_head``       1         6f9bf55                                                       stopped in pin placement
``cl2_io_free``       1         6f9bf55    62      817.7     77.9     940.6     12.4     0    pass
``cl2_io_rslot``      0                                                                       not run
``cl2_io_rseq``       0                                                                       not run
``cl2_io_rdata``      0                                                                       not run
``cl2_io_wctl``       0                                                                       not run
``cl2_io_collect``    1         6f9bf55    3,685   26.9      91.0     184.6     6.4      0    pass
``cl2_io_wbuf``       0                                                                       not run
====================  ========  =========  ======  ========  =======  ========  =======  ===  ===========================

Of the 53 entries of the list, three pass on the current tree
(``cl2_snoop``, ``cl2_bank_srsp`` and ``cl2_pipe_outcome``), one on
``e8b76bd`` (``cl2_core_adapter``), one on ``ee2512d``
(``cl2_bank_decide``), one on ``477198c`` (``cl2_bank_dcmd``) and 18 more on
earlier trees, all with units unchanged since. Two fail, 11 stopped, and 16
have not been run. The router needs 8.5 to 11.6 GB and 1.5 to
3 hours for an entry of about 30,000 cells on a loaded 8-core machine, so one
or two such entries fit a working day. Alone on the machine,
``cl2_core_adapter`` (27,163 cells) routed in 24 minutes with a peak of
8.8 GB. Its third attempt, on ``b916839``, met setup and missed BC hold by
0.5 ps at ``adp_srsp_data[142]``, which leaves the SRSP FIFO's read register
through one gate, so it now repairs hold to 25 ps as ``cl2_wbslot`` does.
``cl2_snoop`` (19,553 cells) routed alone in 43 minutes with a peak of
7.7 GB. The entries that did not pass:

- ``cl2_bank_match`` (10,359 cells) was killed for memory in detailed
  routing while the test run of ``.ci/run`` shared the machine, and its
  second routing from the saved global route did not finish.
- ``cl2_axi_master`` stopped for memory in its first detailed routing.
- ``cl2_mshr_fwd`` (3,341 pins for 1,732 places) and ``cl2_mshr_ar`` (2,011
  pins for 1,220 places) stopped in pin placement on a die sized by
  utilization. They now take the crossbar's pins on every track of M4 to
  M7 and have not been run again.
- The seven leaves that stopped on ``6f9bf55`` were given their floorplan
  settings in ``syn/config.mk`` (pin-bound, hold-bound or spread to 30%)
  and have not been run again.
- ``cl2_xbar`` routed with DRC 0 and misses WC setup by 3.5 ps, and
  ``cl2_ctrack`` misses it by 342.7 ps, because their paths were not yet
  cut.

``cl2_snoop`` passes on its fifth attempt. Its second missed WC setup by
267.8 ps at ``snp_last_p3``, which reads the entry that ``pipe_p3_snp_idx``
selects from the whole table and leaves for ``cl2_bank_srsp`` without a
register, so with the default budgets the path had 20% of the cycle. Both
P3 inputs leave registers of ``cl2_pipe_lookup``, so they now take 15% and
the two outputs of ``cl2_pipe_lookup`` the complement. The third then
missed by 10.4 ps on the snoop pick, from ``snp_core_busy`` through a
buffer tree of about 180 ps to every table entry and on to the rotation
mask ``after_q``. A fourth, repairing setup to 50 ps, came out worse (WC
setup -27.7 ps, BC hold -11.1 ps), and that margin was taken out again.
For the fifth, the busy bits leave the pick where the cores are offered
instead of masking every entry, which a SAT miter of the old and new pick
shows to be the same function. Its detailed routing was stopped for memory
once while ``.ci/run`` shared the machine and was run again from the saved
global route. The worst path left is a flop of ``snp_busy_line_flat`` to
its port, at +0.2 ps under the 85% output budget.

``cl2_bank_srsp`` has passed since its eighth attempt, because the unit now
registers the core number from P2, takes its P3 array write from flops and
the hit vector, and shares the budget of ``srp_write_p3`` with
``cl2_bank_dcmd``, which passes it through two ORs to the data array command
(UNIT PORT BUDGETS in ``syn/cl2.sdc``). ``cl2_bank_dcmd`` failed once with
that budget, because its ``pipe_dcmd_write`` output still had the default
budget, and passes with the valid's.

Bank sub-units that decide outputs from inputs in the same cycle take port
budgets from the neighbouring logic (UNIT PORT BUDGETS in ``syn/cl2.sdc``,
ST-04 in the design review). These budgets hold only while the neighbours
keep the logic that the SDC names, and the bank has not been laid out or
timed as one design with them. ``cl2_plru`` meets WC setup by 9.8 ps,
``cl2_bank_lbuf`` by 10.0 ps and ``cl2_snoop`` by 0.2 ps only.

Reset release
^^^^^^^^^^^^^

The entries time recovery and removal from their own ``rst_n`` pin, which
the SDC lets see the release between 5% and 40% of the cycle after the
clock. No entry holds the synchronizer or the net from it, so ``make pnr``
times that part for the two-bank build before the entries (``bash
syn/flow.sh reset`` runs it alone), and fails when it fails. It synthesizes
the glue that no entry holds (``cl2_top`` and the split parents), cuts each
entry down to a BUFx2 on its ``rst_n`` pin, and times the release from
``u_rst_sync`` at WC and BC with recovery and removal on. The net has
1,766 sinks: 1,694 reset flops of the glue and the pins of 72 entry
instances. The run fails on a negative slack, on an entry pin outside its
budget, or on an entry pin or asynchronous pin of the glue that is neither
tied off nor on the net.

The net is not buffered before the joined layout, so the SDC puts in its
place the tree that layout must build. We assume

- a trunk of 600 um, the Manhattan distance from the middle to a corner of
  a 560 um die (the two-bank cells at 45% utilization and the data, tag and
  buffer macros),
- BUFx12f repeaters every 150 um on M6 and M7, which gave 478 ps per mm at
  WC and 322 ps at BC,
- then two levels of BUFx4 with up to 16 loads each and 50 um per net,
- every sink behind the whole trunk.

On rtl/ tree ``bf5bac2`` the run passes in about 2 minutes with the same
figures as on ``6f9bf55``. Slack is in ps, and an entry pin's slack is
taken against its budget.

=========================================  ========  ========
check                                      WC        BC
=========================================  ========  ========
recovery at the glue flops                 1,152.8   1,396.2
removal at the glue flops                  517.1     312.0
latest release at an entry pin (40%)       117.0     356.3
earliest release at an entry pin (5%)      457.5     237.8
synchronizer, setup                        1,609.8   1,682.3
synchronizer, hold                         67.2      30.8
=========================================  ========  ========

The latest release reaches an entry pin 579 ps after the clock at WC. A
sink beside the synchronizer, behind one repeater and the fanout levels,
sees it 132 ps after the clock at BC, so the earliest release holds without
a balanced tree. The estimate is for the two-bank die only. The default
build is about 2.5 mm^2 (a 1,600 um square). With a 1,600 um trunk the same
glue misses the 40% at WC by 360 ps, so at that size the port budget of
``rst_n`` does not hold under this estimate.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

``make gatesim`` synthesizes each unit of the one-bank, four-set build
(``BANKS`` = 1, ``SETS`` = 4, every option built) to ASAP7 cells with the
stock flow, joins the netlists under the flow's netlist of the top-level
glue and runs ``syn/gate_tb.v`` on them in Icarus, with the platform's RVT
cell models and behavioural models of the macros. The testbench starts from
X, checks that every control output is known after reset and then runs a
short directed test. It runs on the RTL first. It refuses builds with more
than one bank, because one AXI master netlist serves every port. The
Verilator testbenches reach into internal signals and cannot run on a
netlist.

=========================  ===========================================
rtl/ tree                  ``bd85ee6``
cells                      536,667 (bank 226,049, I/O port 84,733)
flops                      92,792
macros                     147
result                     all 591 checks passed, 122 cycles
synthesis                  22 minutes, beside a synthesis of the bank
Icarus compile             61 s, 5.5 GB
Icarus run                 71 s, 2.1 GB
=========================  ===========================================

The RTL run of ``syn/gate_tb.v`` on the same tree passes as well.

CI run
~~~~~~

``.ci/run`` runs ``make lint elab`` first. ``make formal`` then starts in
the background on three slots (``FORMAL_JOBS=3``), because its solver runs
are single-threaded and would otherwise add their whole wall time to the
run, while ``make mutants test coverage`` use one slot per core. The formal
log is printed at the end, and a failure on either side fails the run.

We ran ``.ci/run`` on a fresh clone of rtl/ tree ``bd85ee6`` with an empty
home directory on an 8-core machine. It passed in 32 min 26 s. For its first
five minutes a layout run of ``cl2_snoop`` shared the machine, until the
kernel stopped that run for memory.

==================  ======================================================
target              result
==================  ======================================================
``make lint``       pass
``make elab``       pass
``make mutants``    35 of 35 rows killed or waived (M38 waived)
``make test``       539 as expected, the 13 known failures among them
``make formal``     15 of 15 CI checks as expected, 863 s on three slots
``make coverage``   100% of lines and branches, 10 of 10 cover points,
                    712 of 714 bins
==================  ======================================================

Mutant row M47 puts back the cancel that a WriteBack or Evict made of a
pending snoop of its core, and ``bank.overtaken_snp_mshr_wb`` kills it.

Disk use is bounded in three ways:

- Every build is deleted after its last run (see Coverage above), and the
  copy of a killed mutant goes with its build.
- When ``CCACHE_DIR`` is not set, the test and mutant scripts keep the
  compiler cache in ``build/ccache`` with a cap of 2 GiB
  (``CCACHE_MAXSIZE``). The default cap of ccache is 5 GiB, which alone
  would take most of the disk budget.
- A mutant run stops at the first failing test of its mutant
  (``run_tests.py --stop-on-failure``), because further failures cannot
  change the verdict. A surviving mutant still runs every test of its row.
