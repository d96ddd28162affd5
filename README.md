# Chalcocite-L2

Chalcocite-L2 is a shared, inclusive L2 cache for eight RISC-V application
cores. It holds 2 MiB in four banks of 512 sets and 16 ways with 64-byte
lines, and keeps a precise MESI directory (an 8-bit sharer vector and an
owner per line). It runs from one 575 MHz clock. The RTL is Verilog-2005 and
the testbenches are SystemVerilog for Verilator.

```
   core 0 .. core 7 (REQ, SNP, SRSP, RSP, ACK each)          APB4      irq
        |  |  |  |  |  |  |  |                                 |        ^
  +-----v--v--v--v--v--v--v--v-----+                      +----v--------+--+
  |  8 x cl2_core_adapter           |                      |   cl2_regs      |
  |  credit queues, bank hash,      |                      | masks, error log|
  |  request pool, response queues  |                      +--------+--------+
  +---------------+-----------------+                               |
                  |                                                 |
  +---------------v--------------------------------------------------v--+
  |  cl2_xbar: per-bank age-ordered request arbiters, routing           |
  +-------+---------------+---------------+---------------+-------------+
          |               |               |               |
  +-------v----+  +-------v----+  +-------v----+  +-------v----+
  | cl2_bank 0 |  | cl2_bank 1 |  | cl2_bank 2 |  | cl2_bank 3 |   pipeline, MSHRs,
  +-------+----+  +-------+----+  +-------+----+  +-------+----+   snoops, data, victims
          |               |               |               |
  +-------v---------------v----+  +-------v---------------v----+
  |  cl2_axi_master 0          |  |  cl2_axi_master 1          |
  +-------------+--------------+  +-------------+--------------+
                |  AXI4 256-bit                 |  AXI4 256-bit
                v                               v
             memory                          memory

  I/O AXI4 slave port: cl2_io_port, request source 8 of the crossbar
  (cl2_io_decerr when HAS_IO = 0). Prefetcher: cl2_prefetch, source 9.
```

## Features

| feature | state |
| --- | --- |
| eight five-channel core ports with credits and link-ready levels | built |
| bank hash, 1, 2 or 4 banks by parameter, age-ordered crossbar over the cores and the I/O port, prefetches only in request slots no other source can use | built |
| tag and directory pipeline, 12-cycle hit, way predictor in the pLRU RAM row, pLRU with partition masks, data array driven from per-sub-bank command registers | built |
| 32 MSHRs per bank with chains and wake-ups, 32-entry completion tracker, snoop engine, victim buffer, writeback slots, three response slots and two WbAck slots per core at each bank | built |
| secondary-miss merging of ReadShared before the first grant, victim data handed to a waiting miss | built |
| cache-to-cache forwarding of snooped data from the writeback slot or line buffer | built |
| data array with SECDED per 64 bits | built |
| two AXI4 master ports with ID table, write-address hazard table, SLVERR and DECERR recovery, AR channel from a port register | built |
| APB4 register block, error log with four event ports per bank (victim RAM errors included) and an overflow count, C header `sw/cl2_regs.h` | built |
| performance counters (48 bits, snapshot reads, freeze and clear) | built and wired |
| I/O-coherent AXI4 slave port: bursts split into line requests, 64 read bursts and 32 read lines per bank open, ARREADY held at two lines waiting for one bank, same-ID write ordering, reads that snoop dirty L1s, full-line writes that invalidate, partial writes merged under ownership | built |
| prefetcher (per-core stride and stream, MSHR-occupancy throttle) | built and wired, the banks serve prefetches |
| merge path for AMOs, I/O partial writes and scrubbing (`cl2_bank_rmw`), set interlock held from read to write | built |
| far atomics (the nine A-extension operations, 32 and 64 bits, at the bank once no L1 holds the line) | built |
| maintenance: clean and clean-and-invalidate by address and by set and way, full flush under traffic with progress and interrupt (`cl2_maint`, `cl2_bank_mnt`) | built |
| ECC scrubber (`cl2_scrub`) in the banks' maintenance slots, rate from `SCRUB_INTERVAL` | built |

The specification is in `doc/`: `interface.rst` (ports, messages, coherence,
registers, reset), `architecture.rst` (units, pipeline, budgets),
`protocol_model.rst` (the Murphi models and the rules they settled) and
`design_review.rst` (review findings and the tests that cover them).

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | Verilog-2005 RTL, `rtl/cl2.f` file list, `rtl/include/` localparam files |
| `dv/` | testbenches: `unit/` per unit, `bank/` bank level, `top/` top level, `common/` reference model and AXI memory model, `sva/` bound checkers, `tests/cases/` test inputs and the mutant table |
| `model/` | Murphi models run by `make model` |
| `doc/` | specification (reStructuredText) |
| `syn/` | OpenROAD flow configuration and SDC, the flow script, macro-mapped RAM wrappers for synthesis, the gate-level testbench and macro simulation models |
| `sw/` | register header |
| `scripts/` | test runner, elaboration check, mutant script |

## Running

The test command is:

```
make lint elab mutants test coverage formal
```

It needs Verilator 5.052 or later, slang, Yosys with `read_slang`,
SymbiYosys with the bitwuzla and yices solvers, Python 3 and a C++ compiler.
`.ci/run` installs what is missing from Debian's packages, stops when a tool
is still missing (Debian has no SymbiYosys, bitwuzla or yices package), and
then runs these targets. It runs `make lint elab` first and then `make
formal FORMAL_JOBS=3` beside `make mutants test coverage`, because the
solvers use one thread each. The formal log is printed at the end, and a
failure on either side fails the run.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default build and the build with every option left out |
| `make test` | every unit, bank and top-level testbench in `dv/`, each test on a fixed seed, with assertions on |
| `make elab` | Yosys reads the whole design (both builds) and fails on latches, loops, undriven or multiply driven nets |
| `make mutants` | applies each row of `dv/tests/cases/mutants.tsv` (deliberate test bugs) to a copy and runs its test |
| `make coverage` | every unit and bank test and the top-level tests on the small geometries, built with line and branch coverage; fails below 90% or on a missed cover point (`doc/verification.rst`) |
| `make formal` | SymbiYosys checks of `dv/formal/checks.tsv` marked for CI (`doc/verification.rst`) |
| `make model` | rumur on `model/` (outside CI, installs rumur) |
| `make synth` | OpenROAD flow synthesis of the full design, each distinct unit once, the netlists joined and timed at the slow corner, with a per-module cell table; `UNITS` names units to synthesize and time alone (outside CI) |
| `make place` | the full-size bank netlist of `make synth`, placed and buffered, timed with placement parasitics (outside CI) |
| `make pnr` | the stock layout flow entry by entry over the two-bank build's units, the bank and the I/O port by their sub-units (the whole build is past what one 24 GiB machine routes); `bash syn/flow.sh signoff` rereads finished layouts; a unit passes with every net routed, no router DRC violation, no slew or capacitance violation and no negative setup or hold slack at either corner, on the current `rtl/` tree, and a unit not run fails (outside CI) |
| `make gatesim` | the flow's ASAP7 netlist of the one-bank, four-set build, simulated in Icarus from X through reset with the control outputs checked, then a short directed run (outside CI) |

A single bench or test runs with `python3 scripts/run_tests.py dv/bank` or
`python3 scripts/run_tests.py --filter top.targets dv/top`.

## Measured results

All figures are clock cycles counted inside the simulation. Each names the
test that measured it; every test runs under `make test`.

| figure | target | measured | test |
| --- | --- | --- | --- |
| unloaded hit, request valid to first data beat | 12 | 12 (11 when the predicted way's early read is used) | `top.targets` |
| request to ARVALID on a miss | at most 8 | 8 | `top.targets` |
| two banks of one port missing in one cycle, first and second ARVALID | at most 8 | 8 and 9, listed below | `top.dr13_two_bank_misses` |
| first R beat to first core data beat (forwarded fill) | at most 3 | 3 | `top.targets` |
| loaded hit, eight cores saturating one bank with read hits, worst | at most 96 | 55 | `top.loaded_hit` |
| loaded hit, eight cores and an I/O master keeping ARVALID high with reads to the same bank (16, 8 and 1 ARIDs), worst | at most 96 | 61 (cores), 64 (I/O reads from their first ARVALID cycle) | `top.loaded_hit_io`, `_eight`, `_one_id` |
| the same with the I/O master writing lines of the bank | at most 96 | 1185, listed below | `top.loaded_hit_io_write` |
| loaded hit of the cores while a full flush walks the banks | at most 96 | 151, listed below | `top.loaded_hit_flush` |
| loaded hit of the cores with the scrubber at an interval of 16 cycles, four sets per bank | at most 96 | 163, listed below | `top.spec_loaded_hit_scrub` |
| loaded hit without a snoop of the line while one core stores to and writes back shared lines every 20 cycles | at most 96 | 107 (182 for hits that meet a snoop), listed below | `top.spec_loaded_hit_shared` |
| data-array bandwidth on uniform random hits across four banks | at least 90% | 92.3%, none snooped | `top.throughput` |
| the same with every line evicted after its grant | at least 90% | 92.3% | `top.throughput_evict` |
| reads in flight per AXI port, streaming misses with dirty victims, 86-cycle memory | 43 (requirements' sizing), checked at 90% | 43.3 and 42.9 | `top.dr11_dirty_stream` |
| the same with clean victims | 43, checked at 90% | 42.6 and 42.7 | `top.dr11_clean_stream` |
| one-line I/O reads in flight at the I/O port, misses over four banks | 43, checked at 90% | 66.3 | `top.io_read_stream` |
| snooped hit, request valid to first data beat, owner answering at once | none | 35 (owner without data), 28 (with data) | `top.snooped_hit` |
| loaded hit at one bank, worst, and share of the data-array bandwidth | at most 96 | 59 and 100% (reads with Evicts), 59 and 100% (stores with WriteBacks) | `bank.loaded_hit` |
| hit latency at the bank, P0 to first beat | 8 | 7 predicted, 8 otherwise | `bank.hit_latency` |

Every figure above comes from the `make test` run of this release's tree
(rtl/ tree `ce028dc`).

`make coverage` counts Verilator's line and branch points over `rtl/` for
every unit and bank test and the top-level tests on the small geometries
(409 tests in 53 builds). On this release's tree it measured 100% of lines
and branches after the excluded lines of
`dv/tests/cases/coverage_exclusions.tsv`, each with its reason, and hit
every cover point of the test plan. Verilator places no point on a
continuous assignment without a conditional operator and counts no
toggles, so these figures say which blocks and arms ran, not which
conditions were seen both ways. `make coverage` also counts the bins of the
protocol covergroups of the test plan and fails on any bin that is neither
hit nor listed there with its reason (Functional coverage in
`doc/verification.rst`). It hit 711 of 714 bins, and the three others are
listed below and in the test plan.
`make formal` proves exclusive directory ownership by k-induction (depth 3)
and the bank hit latency by PDR at one bank, two cores and four MSHRs, and
runs the other bank and AXI master checks bounded (depth 25, 22 and 11) with
cover checks that show a hit, a wake and a fence answer inside those depths.
The worst hit at one bank with two cores, from the request's valid at the
bank to its first beat, is proved in three parts: the bank arbiter opens a
request slot at least once in every 35 cycles while a source is eligible
(k-induction, and a reach check shows a closed run of 33), the crossbar's
request arbiter then grants a head within 105 cycles (PDR), and P0 to the
first beat takes 8 cycles (PDR), 113 cycles in all. On this tree the last
part is proved with the maintenance port tied off (`bank_hit_prove`). With
maintenance operations offered freely (`bank_load_prove`) PDR did not close
within 30 minutes, so that check is outside CI and listed below. `cl2_hit_wait_chk` checks the same bound for nine
sources (603 cycles) in every top-level test. `doc/verification.rst` has
the details and the assumptions.

`make synth` (slow corner, before placement, ideal clock) gives the
following per instance at the full geometry (4 banks, 512 sets), each unit
synthesized and timed alone with `syn/cl2.sdc`. The bank ran on rtl/ tree
`aa84d2c` (`make synth UNITS=cl2_bank`), `cl2_regs` on rtl/ tree `63e2a2a`,
`cl2_io_port` on rtl/ tree `8acc373` and the other units on rtl/ tree
`ca1da2c`. `cl2_regs` is this release's version. The I/O port of this
release has its write half split into a control and two slot buffers with
the same logic, and the bank has a parallel pLRU walk and the prefetch-use
row select from P3, none of them synthesized at the full geometry. The
bank of the tree before those two bank changes was timed only at 32 sets,
as given under Known issues. The units were not
joined and timed as one design. Timing is under Known issues.

| module | instances | cells | flops | macros | worst setup slack |
| --- | ---: | ---: | ---: | ---: | ---: |
| `cl2_bank` | 4 | 783,444 | 107,424 | 636 | -105 ps |
| `cl2_io_port` | 1 | 148,278 | 29,267 | 16 | -28 ps |
| `cl2_axi_master` | 2 | 52,368 | 4,657 | 0 | +110 ps |
| `cl2_prefetch` | 1 | 47,198 | 7,780 | 0 | +146 ps |
| `cl2_regs` | 1 | 43,782 | 5,193 | 0 | +196 ps |
| `cl2_xbar` | 1 | 32,094 | 1,800 | 0 | +222 ps |
| `cl2_core_adapter` | 8 | 31,661 | 5,679 | 24 | +29 ps |

`make pnr` takes each entry of the layout list in `syn/flow.sh` through
the stock flow to the end of detailed routing, extracts the routed nets
and times them at WC and BC with the clock tree built. The entries that
have run are below (two-bank build, cells without taps and fillers), one
row per attempt, each with the rtl/ tree it ran on. From `db6f3ca` to this
release's `ce028dc` only `cl2_plru`, `cl2_bank_pfuse`, `cl2_bank_pipe` and
the I/O write half changed (`60f153a` has the first three), and
`cl2_core_adapter` has not changed since `1c2847a`, so a passing row holds
for this release's version of its unit. The port budgets and floorplan
settings that the later attempts use are ST-04 and ST-05 in
`doc/design_review.rst`. The slew and capacitance count joined the
sign-off after the first rows ran and is blank for them. A row without
figures says where its run stopped. Entries without a row have not been
run to the end and are listed under Known issues.

| unit | attempt | parameters | rtl/ tree | cells | macros | area/um^2 | utilization/% | setup WC/ps | hold WC/ps | setup BC/ps | hold BC/ps | DRC | slew, cap | result |
| --- | ---: | --- | --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- |
| `cl2_regs` | 1 | BANKS 2 SETS 128 | `db6f3ca` | 30,687 | 0 | 3,714 | 49.1 | 112.9 | 63.3 | 228.4 | 6.3 | 0 | 0 | pass |
| `cl2_axi_master` | 1 | NBANK 1 BANK_BASE 0 | `db6f3ca` | | | | | | | | | | | stopped for memory in the first iteration of detailed routing |
| `cl2_core_adapter` | 1 | BANKS 2 SETS 128 | `1c2847a` | 26,085 | 12 | 4,709 | 50.3 | 38.4 | 70.5 | 549.4 | 8.0 | 0 | 0 | pass |
| `cl2_bank_match` | 1 | BANKS 2 SETS 128 | `db6f3ca` | | | | | | | | | | | stopped for memory in the first iteration of detailed routing |
| `cl2_bank_dcmd` | 1 | BANKS 2 SETS 128 | `db6f3ca` | 1,978 | 0 | 178 | 71.5 | -131.0 | 64.8 | 117.5 | 13.6 | 0 |  | fail |
| `cl2_bank_dcmd` | 2 | BANKS 2 SETS 128 | `ce028dc` | | | | | | | | | | | stopped in detailed routing with one M7 spacing violation left after 25 iterations, pins on every track of M4 to M7 (at 45%, and again at 30%) |
| `cl2_bank_dcmd` | 3 | BANKS 2 SETS 128 | `ce028dc` | 1,826 | 0 | 157 | 41.3 | 30.1 | 63.9 | 211.1 | 13.2 | 0 | 0 | pass |
| `cl2_bank_decide` | 1 | HAS_ATOMICS 1 | `db6f3ca` | 419 | 0 | 39 | 72.1 | -20.2 | 40.2 | 174.4 | 20.4 | 0 |  | fail |
| `cl2_bank_decide` | 2 | HAS_ATOMICS 1 | `60f153a` | 341 | 0 | 30 | 56.8 | 39.4 | 40.2 | 203.0 | 20.4 | 0 | 0 | pass |
| `cl2_bank_lbuf` | 1 |  | `db6f3ca` | 12,324 | 0 | 1,367 | 59.7 | -24.3 | 40.1 | 121.1 | 7.3 | 0 | 0 | fail |
| `cl2_bank_lbuf` | 2 |  | `ce028dc` | 12,378 | 0 | 1,361 | 59.4 | 10.0 | 40.2 | 171.6 | 6.7 | 0 | 0 | pass |
| `cl2_bank_mnt` | 1 | BANKS 2 SETS 128 | `db6f3ca` | 356 | 0 | 37 | 64.2 | 20.2 | 47.2 | 199.0 | 9.3 | 0 | 0 | pass |
| `cl2_bank_srsp` | 1 |  | `db6f3ca` | 2,066 | 0 | 203 | 65.7 | -209.9 | 59.3 | 88.6 | 8.0 | 0 | 0 | fail |
| `cl2_bank_srsp` | 2 |  | `ce028dc` | 1,939 | 0 | 191 | 61.7 | -156.8 | 60.7 | 120.9 | 8.2 | 0 | 0 | fail |
| `cl2_bank_srsp` | 3 |  | `ce028dc` | 1,893 | 0 | 188 | 60.8 | -74.7 | 60.0 | 151.9 | 8.1 | 0 | 0 | fail |
| `cl2_bank_srsp` | 4 |  | `ce028dc` | 1,893 | 0 | 186 | 60.3 | -26.3 | 59.3 | 171.9 | 7.4 | 0 | 0 | fail |
| `cl2_plru` | 1 |  | `db6f3ca` | 247 | 0 | 23 | 75.3 | -40.7 | 67.1 | 172.4 | 33.2 | 0 |  | fail |
| `cl2_plru` | 2 |  | `60f153a` | 221 | 0 | 19 | 64.1 | 9.8 | 66.5 | 191.9 | 33.3 | 0 | 0 | pass |
| `cl2_bank_pfuse` | 1 | SETS 128 | `db6f3ca` | 544 | 1 | 347 | 21.1 | -133.4 | 69.2 | 123.9 | 17.3 | 0 |  | fail |
| `cl2_bank_pfuse` | 2 | SETS 128 | `ce028dc` | 498 | 1 | 342 | 20.8 | 354.1 | 65.7 | 591.8 | 18.9 | 0 | 0 | pass |
| `cl2_mshr_fwd` | 1 | BANKS 2 SETS 128 MSHRS 32 | `ce028dc` | | | | | | | | | | | flow stopped in pin placement (3,341 pins, 1,732 places) |
| `cl2_mshr_ar` | 1 | BANKS 2 SETS 128 MSHRS 32 | `ce028dc` | | | | | | | | | | | flow stopped in pin placement (2,011 pins, 1,220 places) |
| `cl2_wbslot` | 1 | BANKS 2 SETS 128 | `db6f3ca` | 9,442 | 12 | 2,462 | 50.6 | -165.3 | 64.6 | 85.0 | 2.4 | 0 |  | fail |
| `cl2_bank_fix` | 1 | BANKS 2 SETS 128 | `db6f3ca` | | | | | | | | | | | flow stopped after 4_1_cts |
| `cl2_bank_fix` | 2 | BANKS 2 SETS 128 | `db6f3ca` | 1,967 | 0 | 221 | 67.4 | 578.1 | 65.4 | 833.2 | 8.0 | 0 | 0 | pass |
| `cl2_bank_events` | 1 | HAS_ECC 1 | `db6f3ca` | | | | | | | | | | | flow stopped after 4_1_cts |
| `cl2_bank_events` | 2 | HAS_ECC 1 | `ce028dc` | 2,261 | 0 | 256 | 82.4 | 259.8 | 76.4 | 681.0 | 10.6 | 0 | 0 | pass |
| `cl2_scrub` | 1 | SETS 128 INTERVAL_W 24 PASS_W 16 | `db6f3ca` | 711 | 0 | 77 | 56.4 | 104.4 | 39.8 | 239.2 | 6.8 | 0 | 0 | pass |
| `io_addr_queue` | 1 | DEPTH 2 WIDTH 63 | `db6f3ca` | 927 | 0 | 117 | 58.8 | 615.6 | 63.3 | 852.3 | 6.7 | 0 | 0 | pass |

`.ci/run` on a fresh clone of this release's tree before its last layout
settings (rtl/ tree `ce028dc`, the same RTL and testbench) passed with an
empty HOME in 89 min 24 s on a machine shared with layout runs: lint,
elab, `make mutants` (34 of 34 rows killed or waived), `make test` (445
passed, counting the 4 known failures listed below), `make formal` (12 of
12 checks as expected, 1,639 s) and `make coverage` (100% of lines and
branches, 8 of 8 cover points, 711 of 714 bins). The later changes are in
`syn/config.mk`, `syn/cl2.sdc` and the documents. The test plan (`doc/verification.rst`) has
the times and disk use per target.

`make model` (outside CI) explores the whole state space of every run: the
message model at two cores and two lines (206,833 states), at three cores and
two lines with two requesters active (2,292,167 states, 199 s), and at two
cores with the I/O port and maintenance (3,037,497 states, 245 s), and the
pipeline model. What the cuts leave out is in `doc/protocol_model.rst`.

The mutant table holds 34 rows that CI runs, and `make mutants` killed 33
of them on this tree. Rows M02, M04, M06, M08, M12, M19, M23, M25, M27 and
M30 left it because their lines are gone. M32 is marked gone as well,
because the scrubber's take now follows its registered offer, and M44
puts the same fault on the new line. M36 is marked gone with the R
sequencer's `beat_last`, and M45 puts the same fault on `rb_last`. M38 (the reset value of the prefetcher's table
valid bits) is waived: the prefetcher clears those bits in every cycle its
core is disabled, and `PF_CTRL.ENABLE` resets to 0, so the reset value is
overwritten before any training.

## Known issues

- `top.loaded_hit_io_write` (full, seed 153) fails: with the I/O master
  writing full and partial lines of the loaded bank, a core hit takes up to
  1185 cycles against 96 (556 without a snoop of the line, 83.9 on
  average). An I/O write parked for snoops waits up to about 950 cycles to
  replay, because an MSHR read of an eligible source needs two free
  response slots and the stream of I/O writes keeps one of the port's two
  slots promised. The core requests chained on its line wait with it.
  Seeds 1153 and 2153 give 863 and 821 cycles. The worst-hit trail that the
  test prints shows the hit waiting for an I/O write of its own line whose
  AW came 275 cycles before the request and whose B came 813 cycles after
  it, and the readers of the line then served one at a time, each snooping
  the one before. At seed 1153 a later I/O write of the same line on
  another AWID completed first, which AXI allows, while the core reads
  still waited for the parked one. Holding a source out of new requests while one of its MSHRs wants to
  read gives 339 cycles on this tree (189 without a snoop of the line, 76.7
  on average), and `top.targets`, `top.loaded_hit`, the three
  `top.loaded_hit_io` tests and `top.mnt_random_b4` pass with it, and
  `top.throughput` and `top.throughput_evict` gave 92.3% and 91.6%. It is
  not in this tree because the whole test set has not been run with it,
  `top.loaded_hit_flush` did not finish in 30 minutes with it on a loaded
  machine, and no throughput baseline was taken beside it. The directory error that the hold met
  at `top.mnt_random_b4` (seed 116) on an earlier tree was an Evict from a
  sharer meeting the victim entry of a clean of its line, which left the
  core in the tag directory. The Evict now takes its core out of the
  directory in that case, and the hold only changed the timing. A hold that
  starts after a read has waited 15 cycles has not been built or run.
- `top.loaded_hit_flush` (full, seed 154) fails. Before maintenance was
  limited to its slot on a busy bank a core hit took up to 344 cycles
  against 96. With the slot rule the flush of the loaded bank takes 249,126
  cycles and the worst hit is 151 cycles (115 without a snoop of the line,
  65.6 on average). The worst hits meet snoops, which the loaded-hit budget
  does not count.
- `top.spec_loaded_hit_scrub` (b4s4, seed 162, `SCRUB_INTERVAL` 16)
  fails: a core hit takes up to 163 cycles against 96 (71.0 on average).
  In a trace of the worst case on an earlier tree (117 cycles), the hit reached P0 while a scrub of its own line held the set
  interlock, parked, and replayed after the scrub's install, 28 cycles
  later. The loaded-hit budget does not count a scrub of the hit's line.
  Intervals other than 16 have not been measured on this tree.
- `top.spec_loaded_hit_shared` (b4s4, seed 166) fails: while one core
  stores to and writes back shared lines every 20 cycles, a hit without a
  snoop of its line takes up to 107 cycles against 96. On the full build
  it fails too (seeds 166, 1166 and 2166 give 140, 147 and 124 cycles
  without a snoop). At the ports, concurrent ReadShareds of a line that the
  writer has just written back get their first beats one at a time, about
  41 cycles apart, each followed by that reader's Evict, so the fourth
  reader waits about 140 cycles. The chained reads replay as MSHR work of
  their cores, which needs two of the core's three response slots free
  while its own stream of hits keeps them in use. Not traced inside the
  bank.
- When both banks of a port miss in one cycle the second ARVALID comes 9
  cycles after its request, one over the target, since ARVALID, ARID and
  ARADDR leave a port register (`top.dr13_two_bank_misses` checks the
  first at 8 and the second one cycle later).
- A by-way maintenance operation can report BUS_ERR, and a flush can set
  `FLUSH_ERR`, for a failed write of another line of the set or bank that it
  did not wait for, because the write fence takes errors over the whole time
  it is open.
- A flush waits, per bank, for the writes that bank handed to its AXI master
  before its own walk was done. Writes handed over later are not waited for,
  even while other banks still walk. A by-way operation on a way that a miss
  in flight has taken ends with OKAY and does not clean the line the miss
  installs. Both follow the Maintenance and Flush sections of
  `doc/interface.rst`.
- A bank's full prefetch queue holds the cores' lines in their generators
  for up to 15 cycles before it drops them, so a core's prefetch line can
  wait up to 128 cycles for its bank, and more windows may be dropped for
  busy job slots under heavy load.
- A grant answered ECC_ERR takes the core out of the directory in a repair
  pass. Until it is done, misses and maintenance operations in the line's
  set replay, so a stream of hits in one set could delay a miss. The repair
  queue holds four entries, and only an assertion checks that it never
  overflows. For about 10 cycles a hit that needs no snoop can still see the
  core in the directory and be answered DataShared.
- One-line I/O writes that all use one AWID reach 0.083 lines per cycle,
  because each waits for the completion of the one before (0.492 with
  eight AWIDs). The 16 write-slot lines (8,192 bits) are in flops with a
  write enable per byte, in one `cl2_io_wbuf` per bank, because the head presents its line in the cycle
  it is chosen while the RAM wrapper answers two cycles after its address
  and has no byte mask. The read side keeps 64 bursts and 128 read lines,
  whose addresses, links and age matrices are in flops (about 14,000
  flops by estimate, not yet synthesized).
- The MSHR tables stay in flops. They are read at P0 with an index known one
  cycle before, and a RAM needs it two cycles before.
- Only a new ReadShared merges, and only onto the chain tail. A ReadShared
  behind a chained waiter, or a replayed one, waits in the chain.
- A dirty victim entry whose memory write has started does not hand its data
  over. The miss reads memory after the write completes.
- A core cannot be reset alone while the L2 runs.
- Three covergroup bins are not hit by `make coverage` and are listed with
  their reasons under Bins not hit in `doc/verification.rst`: a reset while
  a prefetcher job, request or training is busy.
- A random test's stimulus can change when local variables are added to
  its task, so a listed seed may stop reproducing its case after an
  unrelated testbench edit. `top.loaded_hit` gives the same figures for
  every seed, so its seed does not vary the traffic.
- `make formal` proves the bank hit latency by PDR (critical half 8 cycles
  after P0, 7 with an early read, the other half one cycle later) at one
  bank, two cores, four MSHRs and two sets, with ECC and atomics off. With
  atomics built the first beat is checked only to depth 40
  (`bank_load_amo_short`, outside CI), and a PDR run of that build left
  `hit_first_beat` open after 2 h 10 min. The bank's data-port, directory
  and snoop checks are bounded at depth 25, the MSHR wait chains at 22, and
  the AXI master checks with the write fences at 11.
- `bank_load_prove`, the hit latency from P0 with the maintenance port
  free, did not close within 30 minutes on this tree (PDR at frame 12) and
  is outside CI. The same properties are proved with the port tied off
  (`bank_hit_prove`, in CI) and were proved with it free on the tree before
  the maintenance take was registered.
- The worst-hit bound from the bank's request input to the first beat (113
  cycles) is proved only at two cores, for a request whose source stays
  eligible, with ECC off. At nine sources its figure of 603 cycles is
  checked only in simulation by `cl2_hit_wait_chk`, and the time a source
  waits to become eligible (for a free MSHR, tracker entry or response
  slot) is not bounded. The loaded-hit budget of 96 cycles is not bounded
  formally, and its per-operation maintenance charge was derived before the
  maintenance take was registered.
- Timing is not met (`make synth`, slow corner, before placement, ideal
  clock, every port given 40% of the cycle by `syn/cl2.sdc`). The full-size
  bank alone (`make synth UNITS=cl2_bank`, 4 banks, 512 sets) was last
  timed on rtl/ tree `aa84d2c`: 783,444 cells, 107,424 flops, 636 macros
  and a worst setup slack of -105 ps (TNS -3.0 ns). The full-size run needs
  more time and memory than a shared machine gives, so the bank of the later
  trees was timed at 4 banks and 32 sets (`BANKS=4 SETS=32 bash
  syn/flow.sh synth cl2_bank`). Only the tag RAM address paths depend on the
  set count. On rtl/ tree `1c2847a` (the release before the changes below)
  it gave -390 ps (TNS -17.0 ns, 786,060 cells). The writeback slots' offer
  hold had put `xbar_req_valid` in front of `bank_req_open` (-235 ps, an
  input-to-output path) and of the slot counters and `bank_src_ok` (-390 ps,
  28 levels), and the victim valid bits reached `rsp_busy` and `valid_c0`
  through the P4 maintenance clear and the P3 tag compare (-146 and -136
  ps). This tree keeps the MSHR requester decoded in flops, decides the
  offer hold without the request input, compares tags at P3 on the row with
  the P4 install only and picks snoops per core. Without the per-core snoop
  pick only the snoop pick failed (-274 ps, TNS -3.3 ns, 23 endpoints, with
  a prefix-OR pick that was slower than the original chain). With it, on
  rtl/ tree `ce1639b`, the bank has 812,236 cells and a worst slack of -130
  ps (TNS -39.5 ns). The snoop pick from its own pointer misses by 50 ps (32
  levels). `xbar_req_valid` misses the MSHR state by up to 130 ps (658
  endpoints, 12 levels) because `pipe_p0_alloc` was mapped to one INVx1
  with 23 loads (520 ps), where the run before drove the same logic with a
  BUFx2 and met it. `xbar_req_valid` to `mnt_ecc_q` misses by 31 ps. No
  path into the arbiter, the data array command or `rsp_busy` fails.
- `cl2_io_port` alone at the full geometry (rtl/ tree `8acc373`, which
  holds this release's I/O port) has 148,278 cells, 29,267 flops and 16
  macros and misses by 28 ps (TNS -341 ps, 20 endpoints), against 607 ps
  before. All 20 endpoints are reached from the R sequencer's pick through
  the chosen head slot to the read pools' `slot_busy` (19 levels), mostly
  through one unbuffered net before placement. The tree before the age-pick
  change met the clock by 39 ps. No input reaches an output in the same
  cycle.
- The units have not been joined and timed as one design on a current
  tree, and `make place` was not run. `cl2_axi_master` (+110 ps),
  `cl2_prefetch` (+146 ps), `cl2_xbar` (+222 ps) and `cl2_core_adapter`
  (+29 ps) were last timed on rtl/ tree `ca1da2c`, and `cl2_regs` meets
  the clock by 196 ps on this release (ST-01 in
  `doc/design_review.rst`). `axm_r_valid`, `axm_r_err` and `axm_r_mshr`
  reach `bank_rspd_valid` in the same cycle (the second beat of a
  forwarded fill), which keeps the first R beat 3 cycles from the core.
- `make pnr` does not pass: of the 37 entries of the layout list, 12 have
  passed, `cl2_bank_srsp` fails after four attempts, `cl2_wbslot` fails
  its first attempt by 165 ps at WC setup on its read-port outputs
  (`wb_rd_stag`, `wb_rd_line`, `wb_rd_txn`; the path was not traced), the
  table under Measured results gives each run, and the
  others have not been run to the end. The router needs 8.5 to 11.6 GB and 1.5 to 3 hours for a unit of
  about 30,000 cells on a loaded 8-core machine, so one or two such units
  fit a working day. `cl2_axi_master` and `cl2_bank_match` were stopped in
  their first iteration of detailed routing when the machine ran out of
  memory. Not yet run to the end: `cl2_prefetch`, `cl2_xbar`,
  `cl2_axi_master`, `cl2_io_rd`, `cl2_io_wctl`, `cl2_io_wbuf`,
  `io_w_queue`, and the bank's `cl2_bank_rows`, `cl2_bank_match`, the five
  MSHR sub-units, `cl2_snoop`, `cl2_data_array`, `cl2_victim`,
  `cl2_bank_mrg`, `cl2_bank_arb`, `cl2_bank_rsp`,
  `cl2_ctrack`, `bank_lba` and `bank_lbb`.
- Bank sub-units whose outputs are decided from their inputs in the same
  cycle failed WC setup in their first layout, because every port had 40%
  of the cycle outside, as for a registered boundary (ST-04 in
  `doc/design_review.rst`). Their second attempts use a parallel pLRU walk,
  the prefetch-use row select from P3, and port budgets taken from the
  neighbouring logic (UNIT PORT BUDGETS in `syn/cl2.sdc`, a reason on each
  line). `cl2_plru`, `cl2_bank_decide`, `cl2_bank_pfuse` and
  `cl2_bank_dcmd` pass, and so does `cl2_bank_lbuf` with its P4 selects
  budgeted, by 10.0 ps at WC. `cl2_bank_srsp`
  still misses WC setup by 26.3 ps after four attempts, from its core
  number input `core_p4` through the snoop response's directory value to
  `srp_dir_p4`, which keeps its 40% because the pipeline muxes it into the
  tag RAM's write data. Its attempts added budgets for the P4 stage inputs,
  then the snoop engine's busy flops, then the MSHR file's in-pipeline
  flops (-210, -157, -75 and -26 ps). These
  budgets hold only while the neighbours keep the logic named in the SDC,
  and the bank has not been laid out or timed as one design with them.
  `cl2_plru` meets WC setup by 9.8 ps only.
- Units whose outputs come straight from registers need a hold buffer per
  output at BC (ST-05), so `cl2_bank_fix` and `cl2_bank_events` may add
  buffers up to half their instance count. The MSHR sub-units that read
  every entry have more pins than a die sized by utilization has places
  on M4 and M5 (`cl2_mshr_fwd` 3,341 pins, `cl2_mshr_ar` 2,011), so they
  take the crossbar's pins on every track of M4 to M7.
  `cl2_bank_dcmd` kept one M7 spacing violation with that pin placement
  and passes with its pins on M4 and M5 at 30% utilization.
- The bank and the I/O port are laid out by their sub-units, and the
  bank's pipeline (40,310 cells whole), MSHR file (57,694) and the I/O
  port's write half (45,165) are split once more by theirs. The write half
  is its control `cl2_io_wctl` (6,280 cells) and one slot buffer
  `cl2_io_wbuf` per bank (21,247 cells), and `cl2_io_wr` only joins them
  (ST-06). The logic these parents hold between their sub-units is not
  laid out: in `cl2_bank` the configuration registers, request opcode
  mapping and AMO checks, line-buffer port selection and read registers,
  error and event selection, the scrubber's share of the maintenance port
  and the maintenance status; in `cl2_bank_pipe` the P0 to P4 stage
  registers, tag initialization, lines waiting for a directory repair, row
  write data and the outcomes sent to the other bank units; in `cl2_mshr`
  the entry state and its update, free-entry choice, requester kinds,
  retirement and the work offered to the arbiter; in `cl2_io_port` the
  queue control, per-bank request heads and response slot counters.
  `cl2_io_rd` is listed at 16 read bursts instead of 64 (38,081 cells).
  The sizes of the other entries are from `syn/flow.sh size` and all are
  under 40,000 cells (`cl2_prefetch` 39,578).
- `make gatesim` runs on the one-bank, four-set build (`BANKS 1 SETS 4`,
  every option in). Each unit is synthesized to ASAP7 cells on its own by
  the stock flow from `syn/config.mk`, the netlists are joined under the
  flow's netlist of the top-level glue, and Icarus runs `syn/gate_tb.v` on
  them with the platform's RVT cell models and behavioural models of the
  macros the netlist uses. On rtl/ tree `1c2847a` (the tree before this
  release's bank, I/O port and error log changes, which have not been run
  at gate level) the build is 573,451 cells, 98,274 flops and 135 macros
  (bank 215,860 cells, I/O port 136,035), and from X it passes all 591
  checks in 122 cycles. The syntheses took about three hours on a loaded
  machine, the Icarus compile 97 s at 5.9 GB and the run 107 s at 2.2 GB.
  A run on this release's tree was stopped for memory during the bank's
  synthesis, so the later bank, I/O port, error log, pLRU, prefetch-use and
  I/O write-half changes have not been simulated at gate level. The RTL
  run of `syn/gate_tb.v` on this tree passes. It refuses builds with more than
  one bank, because it uses one AXI master netlist for every port. The
  Verilator testbench reaches into internal signals and cannot run on a
  netlist.
- The response queues (6 x 256 bits) and SRSP FIFOs (2 x 256 bits) of the
  core adapters stay in flops under `cl2_ram_1r1w`, because the smallest
  two-port macro takes more area for them. Merging each adapter's four
  response queues into one 24 x 256 array would map to macros.
