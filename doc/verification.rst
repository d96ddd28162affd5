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
small geometries (``b1s4``, ``b4s4`` and ``b4s4_noamo_noecc``), 312 tests in
53 builds. Patterns in the selection file match ``bench.test@build``. The
512-set top-level builds add no RTL coverage over the other benches. The
last run measured:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - figure
     - lines
     - branches
   * - CI selection, no exclusions
     - 4056 of 4078 (99.5%)
     - 1583 of 1584 (99.9%)
   * - CI selection, 26 lines excluded
     - 4055 of 4055 (100%)
     - 1582 of 1582 (100%)

Every cover point was hit. The last run, after an RTL change, took
31 min with two jobs on a shared 8-core machine and 46 min of CPU time.
The tests of the CI selection take 17 min of run time together, and the
slowest are top-level random tests of about 25 s each.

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
run in every bank and top test. A bounded check
states its depth, and it counts only as that.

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

Bank hit latency
~~~~~~~~~~~~~~~~

``cl2_bank_hit_fv`` is one bank (``BANKS`` = 1, ``SETS`` = 2) with 32 MSHRs,
because the bank has no parameter for fewer. Two cores are active. The
harness plays the crossbar, which grants only an eligible source in an open
read window, and the cores, which answer their one outstanding snoop with
its tag, send WriteBacks and Evicts of any line, free response slots only
for messages already sent and acknowledge each grant once. Memory returns
two beats, critical half first, only for an MSHR whose AR was taken. The
maintenance port, the partition masks and the scrubber are tied off.

The properties are:

- A new request that P4 grants from the data array sends its critical half
  8 cycles after P0, or 7 after an early read of the predicted way, and the
  other half in the next cycle, to its own source and transaction. This is
  the bank's share of the unloaded hit in the pipeline table of the
  architecture document (P0 in cycle 3, first beat on ``bank_rspd`` in
  cycle 11).
- At most one of the first beat, the second beat, a forwarded fill and an
  AmoResult drives the data port in a cycle.
- Every directory row written is exclusive.

AXI master read path
~~~~~~~~~~~~~~~~~~~~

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
     - proved, k-induction depth 3, 2 s
     - ``cl2_bank_decide`` with AMOs, ``cl2_bank_mnt``, ``cl2_bank_srsp``
   * - ``bank_hit_short``
     - yes
     - bounded, depth 14, 61 s. No hit is reachable this early, so only
       the data-port and directory properties are exercised.
     - ``HAS_ECC`` = 0, ``HAS_ATOMICS`` = 0
   * - ``axi_master_short``
     - yes
     - bounded, depth 10, 84 s
     - two banks, 64 read IDs
   * - ``bank_hit``
     - no
     - bounded, depth 24, 61 min. The first hit's first beat falls in
       step 23 and is checked.
     - ``HAS_ECC`` = 0, ``HAS_ATOMICS`` = 0
   * - ``bank_hit_reach``
     - no
     - first hit at P4 in step 19, 11 min
     - ``HAS_ECC`` = 0, ``HAS_ATOMICS`` = 0

The times are wall-clock on a shared 8-core machine with two checks at a
time, and ``make formal`` took 87 s. Under heavier load the same run took
5 min. ``python3 scripts/formal.py --all`` also runs the rows left out of CI.

Open points:

- k-induction of the bank harness at depth 12 did not finish within 30
  minutes with yices or 39 minutes with bitwuzla, and PDR on the AXI master
  harness did not finish within 40 minutes. Both checks are therefore
  bounded.
- The bank is proved with 32 MSHRs and without ECC or AMOs. Built with
  ``HAS_ECC`` = 1 the data array and line buffers stay in the model, because
  the double-bit flag feeds control, and the first steps already take
  minutes.
- The bank harness checks the bank's fixed latency from P0. The wait for a
  read window under load (the loaded-hit budget) is not checked formally.
- The crossbar has no formal check yet.
