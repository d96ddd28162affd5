Coverage and formal checks
==========================

Two targets measure how much of the RTL the testbenches reach and prove a
few properties that random simulation misses most easily. ``make coverage``
runs ``scripts/coverage.py`` and ``make formal`` runs ``scripts/formal.py``.
Both fail on anything they cannot decide: a missing tool, a build or test
failure, a line they cannot parse, a time-out or an undecided proof.

Coverage
--------

We build every testbench again with ``--coverage-line --coverage-user`` and
run the tests listed in ``dv/tests/cases/coverage_tests.txt``. Listed known
failures are never run, and a selected test that fails stops the target.
Each run writes its own data file, and ``verilator_coverage --write`` merges
them. Only the files under ``rtl/`` are counted, summed over all instances
and parameter sets.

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

The CI selection is every unit and bank test and the top-level tests of the
small geometries (``b1s4``, ``b4s4`` and ``b4s4_noamo_noecc``), 345 tests in
53 builds. Patterns in the selection file match ``bench.test@build``. The
512-set top-level builds add no RTL coverage over the other benches. The
last run, by ``make coverage`` in ``.ci/run`` on an idle 8-core machine,
measured 4295 of 4295 lines and 1616 of 1616 branches (100%) with the 26
lines of ``dv/tests/cases/coverage_exclusions.tsv`` excluded, and hit every
cover point. It took 450 s with eight jobs. The figures without exclusions
were not measured for this release.

Note that Verilator measures blocks and branch arms only, with no expression
or toggle coverage, so a full score does not mean that every condition of a
decision was seen both ways.

Formal checks
-------------

The checks are listed in ``dv/formal/checks.tsv`` with their SymbiYosys
file, task, kind and time limit. Yosys reads the RTL with ``read_slang``,
and the harnesses in ``dv/formal/`` use immediate assertions, because
``read_slang`` does not take concurrent properties with implication. Every
asserted property is also written as concurrent SVA in a bound checker
(``cl2_bank_formal_chk`` and ``cl2_axi_master_formal_chk``, and the ID and W
order checks of ``cl2_axi_master_chk``), which the coverage builds bind and
run in every bank and top test. A bounded check states its depth, and it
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
- An MSHR that waits on a predecessor names a valid entry other than
  itself, and no two waiting entries name the same predecessor. A
  retirement wakes at most one entry. Together these mean that every waiter
  is woken exactly once, when its predecessor retires.

The MSHR-chain properties are checked to depth 22 and the others to depth
25. Two reach checks show that the depths cover the behaviour. The BMC
engine checks the steps in order, so the first beat of a hit can appear no
earlier than step 23 (a hit needs an earlier miss, its fill and a second
request for the line) and the first wake of a waiting MSHR no earlier than
step 18. Depth 25 checks both beats of the earliest hit, and depth 22
checks the first four steps after the earliest wake. The simulation twin
checks the same chain rules with 32 MSHRs.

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
     - proved, k-induction depth 3, 4 s
     - ``cl2_bank_decide`` with AMOs, ``cl2_bank_mnt``, ``cl2_bank_srsp``
   * - ``bank_hit_prove``
     - yes
     - proved by PDR, 7 min 32 s
     - bank harness
   * - ``bank_short``
     - yes
     - bounded, depth 25, 6 min 57 s
     - bank harness
   * - ``bank_chain_short``
     - yes
     - bounded, depth 22, 6 min 53 s
     - bank harness
   * - ``bank_hit_reach``
     - yes
     - first beat of a hit in step 23, 5 min 34 s
     - bank harness
   * - ``bank_wake_reach``
     - yes
     - first wake in step 18, 2 min 13 s
     - bank harness
   * - ``axi_master_short``
     - yes
     - bounded, depth 11, 11 min 3 s
     - two banks, 64 IDs
   * - ``axi_fence_cover``
     - yes
     - answered fence in step 10, 2 min 4 s
     - two banks, 64 IDs
   * - ``bank_hit_prove_m32``
     - no
     - proved by PDR, 7 min 17 s
     - bank harness with ``MSHRS`` = 32

The times are wall-clock on a shared 8-core machine under heavy load (a
load average near 19), with two checks at a time. The five bank checks took
15 min 19 s together and the two AXI master checks 13 min 6 s one after the
other. About 1.5 min of CPU of every bank check goes into building the
gate-level model. ``python3 scripts/formal.py --all`` also runs the rows
left out of CI.

Open points:

- The data-port, directory, snoop and MSHR-chain properties of the bank are
  bounded. In trials with an earlier form of the script, PDR closed the
  data-port property after 18 minutes, left the directory and snoop
  properties open after 34 minutes and the chain rules after 12 minutes.
- The bank is checked with two sets, without ECC or AMOs, and with four
  MSHRs except for the hit-latency proof with 32 MSHRs outside CI.
  Built with ``HAS_ECC`` = 1 the data array and line buffers stay in the
  model, because the double-bit flag feeds control, and the first steps
  already take minutes.
- The bank harness proves the bank's fixed latency from P0. The wait for a
  read window under load (the loaded-hit budget of 96 cycles) is not
  bounded formally, because a bound needs fairness assumptions on every
  core and on memory, and a depth above 96 cycles.
- The AXI master checks are bounded. ``bmc3`` gets no further than step 7
  on this harness within 10 minutes, so it stays on ``smtbmc``.
- The crossbar has no formal check yet.
