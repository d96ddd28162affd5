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
| 32 MSHRs per bank with chains and wake-ups, completion tracker, snoop engine, victim buffer, writeback slots | built |
| secondary-miss merging of ReadShared before the first grant, victim data handed to a waiting miss | built |
| cache-to-cache forwarding of snooped data from the writeback slot or line buffer | built |
| data array with SECDED per 64 bits | built |
| two AXI4 master ports with ID table, write-address hazard table, SLVERR and DECERR recovery, AR channel from a port register | built |
| APB4 register block, error log with three event ports per bank and an overflow count, C header `sw/cl2_regs.h` | built |
| performance counters (48 bits, snapshot reads, freeze and clear) | built and wired |
| I/O-coherent AXI4 slave port: bursts split into line requests, same-ID write ordering, reads that snoop dirty L1s, full-line writes that invalidate, partial writes merged under ownership | built |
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
then runs this command.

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
| `make pnr` | the stock layout flow unit by unit at reduced sizes (the two-bank build is past what one 24 GiB machine routes); a unit passes with every net routed, no router DRC violation and no negative setup or hold slack at either corner, on the current `rtl/` tree, and a unit not run fails (outside CI) |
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
| loaded hit, eight cores and the I/O port (two reads open) on one bank, worst | at most 96 | 64 (cores), 36 (I/O reads) | `top.loaded_hit_io` |
| the same with eight I/O reads open | at most 96 | 150 (I/O reads), listed below | `top.loaded_hit_io_eight` |
| loaded hit, eight cores with the I/O port writing full and partial lines of the bank, worst core hit | at most 96 | 166 (142 without a snoop), listed below | `top.loaded_hit_io_write` |
| loaded hit, eight cores while a full flush walks the banks, worst core hit | at most 96 | 314 (280 without a snoop), listed below | `top.loaded_hit_flush` |
| data-array bandwidth on uniform random hits across four banks | at least 90% | 91.6%, none snooped | `top.throughput` |
| the same with every line evicted after its grant | at least 90% | 79.4%, listed below | `top.throughput_evict` |
| reads in flight per AXI port, dirty streaming misses, 86-cycle memory | 43 (requirements' sizing), checked at 90% | 24.4 and 24.6, listed below | `top.dr11_dirty_stream` |
| snooped hit, request valid to first data beat, owner answering at once | none | 35 (owner without data), 28 (with data) | `top.snooped_hit` |
| loaded hit at one bank, worst | at most 96 | 67 (reads with Evicts), 63 (stores with WriteBacks) | `bank.loaded_hit` |
| hit latency at the bank, P0 to first beat | 8 | 7 predicted, 8 otherwise | `bank.hit_latency` |

`make coverage` counts Verilator's line and branch points over `rtl/` for
every unit and bank test and the top-level tests on the small geometries
(345 tests in 53 builds): 4295 of 4295 lines and 1616 of 1616 branches
after the 26 excluded lines of `dv/tests/cases/coverage_exclusions.tsv`,
each with its reason. Every cover point of the
test plan is hit. Verilator places no point on a continuous assignment
without a conditional operator and counts no toggles, so these figures say
which blocks and arms ran, not which conditions were seen both ways.
`make coverage` also counts the bins of the protocol covergroups of the
test plan and fails on any bin that is neither hit nor listed there with
its reason (Functional coverage in `doc/verification.rst`).
`make formal` proves exclusive directory ownership by k-induction (depth 3)
and the bank hit latency by PDR at one bank, two cores and four MSHRs, and
runs the other bank and AXI master checks bounded (depth 25, 22 and 11) with
cover checks that show a hit, a wake and a fence answer inside those depths.
`doc/verification.rst` has the details.

`make synth` (slow corner, before placement) counts the full design as
follows. It ran on the tree before the last writeback-slot, victim, arbiter
and P3 victim-choice changes of this release. Its timing is under Known
issues.

| module | instances | cells | flops | macros |
| --- | ---: | ---: | ---: | ---: |
| `cl2_bank` | 4 | 730,424 | 101,012 | 636 |
| `cl2_core_adapter` | 8 | 384,968 | 76,888 | 0 |
| `cl2_axi_master` | 2 | 104,736 | 9,314 | 0 |
| `cl2_io_port` | 1 | 78,205 | 14,761 | 24 |
| `cl2_prefetch` | 1 | 47,198 | 7,780 | 0 |
| `cl2_regs` | 1 | 39,779 | 4,942 | 0 |
| `cl2_xbar` | 1 | 32,015 | 1,768 | 0 |
| `cl2_top` glue | 1 | 34 | 14 | 0 |
| total | | 1,417,359 | 216,479 | 660 |

A whole `.ci/run` from a fresh clone (lint, elab, 36 mutants, 375 tests,
coverage over 345 tests, formal) took 24 min 46 s on an otherwise idle
8-core machine.

`make model` (outside CI) explores the whole state space of every run: the
message model at two cores and two lines (206,833 states), at three cores and
two lines with two requesters active (2,292,167 states, 199 s), and at two
cores with the I/O port and maintenance (3,037,497 states, 245 s), and the
pipeline model. What the cuts leave out is in `doc/protocol_model.rst`.

The mutant table holds 36 rows that CI runs. Rows M02, M04, M06, M08, M12,
M19 and M23 left it because their lines are gone. M38 (the reset value of the prefetcher's table
valid bits) is waived: the prefetcher clears those bits in every cycle its
core is disabled, and `PF_CTRL.ENABLE` resets to 0, so the reset value is
overwritten before any training.

## Known issues

- `top.dr11_dirty_stream` (full, seed 131) fails: with every miss evicting a
  dirty line and an 86-cycle memory, each AXI port holds 24.4 and 24.6 reads
  in flight against the 38.7 checked (90% of the 43 that the requirements
  derive). REQ credits are not the limit, since every bank sees a request
  head from each core in every open window. Read windows are lost because no
  source is eligible (the 24 completion trackers are full in 45% of windows,
  and a core's two response slots at a bank are often both held), and a
  dirty-victim miss costs about five pipeline cycles where the target allows
  4.5. Four response slots per core pass the test (38.8 and 39.0) but lower
  `bank.loaded_hit` from 100% to 87% of bandwidth, so they are not built.
- `top.throughput_evict` (full, seed 56) gives 79.4% of the data-array
  bandwidth when every line is evicted after its grant. Hits and WbAcks share
  a core's two response slots at a bank, and a busy core's writeback slots
  are still full at times.
- `top.loaded_hit_io_eight` fails: with the I/O master keeping eight reads
  open to the loaded bank an I/O read takes 150 cycles, about 19 cycles more
  per open read beyond one. The I/O head takes its age when it comes into
  view, so the crossbar's age order cannot favour older I/O reads without an
  arrival age from the I/O port. The loaded-hit figure of `doc/interface.rst`
  counts two open I/O reads.
- `top.loaded_hit_io_write` (full, seed 153) fails: with the I/O master
  keeping full-line and partial one-line writes to the loaded bank's lines
  open beside the eight cores' hits, a core hit takes up to 166 cycles
  against 96 and the hits average 81.9 cycles. Each I/O write invalidates
  the L1 copies of its line, so some reads find an owner to snoop. The
  worst of those takes 166 cycles and the worst hit that needs no snoop 142.
  The cause has not been traced.
- `top.loaded_hit_flush` (full, seed 154) fails: while a full flush walks
  the banks under the cores' loaded-hit stream, a core hit takes up to 314
  cycles against 96 (280 for a hit that needs no snoop, average 186.7).
  The flush ends correctly after 68,514 cycles, and bank 0 delivers 8,963
  hit lines in that time, 26% of one line every two cycles. The cause has
  not been traced.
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
- The protocol covergroups of `make coverage` have not been counted over
  the whole selection. Over 135 runs of 128 of the 176 bank and top-level
  tests, partly on builds from before the last covergroup fixes, 682 of
  705 bins were hit and 12 are listed as not hit in
  `doc/verification.rst`. The other 11 were not hit: a reset with AXI reads,
  AXI writes, bank writes, a maintenance operation or a flush in progress,
  AMOs and I/O requests meeting a by-address maintenance operation of their
  line, an I/O read whose fill got DECERR, and an I/O partial write meeting
  a corrected word. `make coverage` fails until each is hit or listed with
  its reason.
- An uncorrectable word read from a victim RAM is not reported (the
  decoder's double-error flag is unused there).
- The MSHR tables stay in flops. They are read at P0 with an index known one
  cycle before, and a RAM needs it two cycles before.
- The I/O port keeps 16 read slots, so a read stream falls below the channel
  rate beyond about 24 cycles of bank latency, and one-line writes that all
  use one AWID reach only 0.083 lines per cycle because each waits for the
  one before. Its 16 write-slot lines (8,192 bits) are in flops with a write
  enable per byte, because the head presents its line in the cycle it is
  chosen while the RAM wrapper answers two cycles after its address and has
  no byte mask.
- Only a new ReadShared merges, and only onto the chain tail. A ReadShared
  behind a chained waiter, or a replayed one, waits in the chain.
- A dirty victim entry whose memory write has started does not hand its data
  over. The miss reads memory after the write completes.
- A core cannot be reset alone while the L2 runs.
- A random test's stimulus can change when local variables are added to
  its task, so a listed seed may stop reproducing its case after an
  unrelated testbench edit. `top.loaded_hit` gives the same figures for
  every seed, so its seed does not vary the traffic.
- `make formal` proves the bank hit latency by PDR (critical half 8 cycles
  after P0, 7 with an early read, the other half one cycle later) at one
  bank, two cores, four MSHRs and two sets, with ECC and atomics off, and
  with 32 MSHRs outside CI (`python3 scripts/formal.py --all`). The bank's
  data-port, directory and snoop checks are bounded at depth 25, the MSHR
  wait chains at 22, and the AXI master checks with the write fences at 11.
  The loaded-hit budget of 96 cycles is not bounded formally, and the
  crossbar has no formal check. `doc/verification.rst` lists what is assumed.
- Timing is not met. `make synth` (each distinct unit synthesized once, the
  netlists joined and timed at the slow corner before placement, ideal
  clock, no wire load, on the same tree as the cell table above) gives a
  worst setup slack of -177 ps and a TNS of -37.7 ns over six failing
  groups:

  | slack | levels | start to end | endpoints |
  | ---: | ---: | --- | ---: |
  | -177 ps | 37 | MSHR table (`way_q`) to the data array's `read_c0` | 12 |
  | -144 ps | 39 | MSHR table to the arbiter's `bank_src_ok` | 144 |
  | -116 ps | 36 | MSHR table to the response unit's `rsp_busy` | 12 |
  | -106 ps | 39 | MSHR table to the AR register (`bank_ar_line`) | 188 |
  | -104 ps | 36 | MSHR table to the data command's `early_p3` | 16 |
  | -45 ps | 13 | input `apb_psel` to the `cl2_perf` counters | 37 |

  The MSHR table write is enabled by the late `pipe_p0_alloc`; writing the
  free entry in every cycle that has one would take it off these paths. Bank
  0 timed alone against the unit SDC (40% of the cycle on every port) gives
  -425 ps, TNS -27.5 ns, mostly the arbiter's forward-slot query and
  `bank_req_open`, which still depends combinationally on `xbar_req_valid`
  (-96 ps input to output), as does `bank_mnt_take` on `mnt_req_valid`.
  The write fence of the AXI master has not been timed alone.
- `make pnr` runs the stock flow unit by unit from `syn/config.mk` and
  `syn/cl2.sdc` and fails every unit: none has passed. `cl2_regs`
  (25,461 cells, two banks) at 40% utilization left 8,455 router violations
  after the first detailed-routing pass, three quarters on M2, with global
  routing below 40% on every layer. At 30%, density 0.50 and one site of
  cell padding it was stopped at 40% of the first pass with 1,490
  violations. Setup after global routing was +12 ps and hold +10 ps. Those
  runs used RTL from before this release. The other units were not run.
- `make gatesim` runs on the one-bank, four-set build (`BANKS 1 SETS 4`,
  every option in). Each unit is synthesized to ASAP7 cells on its own by
  the stock flow from `syn/config.mk`, the netlists are joined under the
  flow's netlist of the top-level glue, and Icarus runs `syn/gate_tb.v` on
  them with the platform's RVT cell models and the behavioural models of
  the three macros the netlist uses (`fakeram7_64x256`,
  `fakeregfile_32x46`, `fakeregfile_64x64`). The build is 528,271 cell
  instances with 89 macros. From X it passes all 591 checks in 122 cycles.
  The syntheses take 46 minutes (27 of them for the bank), the Icarus
  compile 3 minutes at 5.2 GB and the run 3 minutes at 1.9 GB. It refuses
  builds with more than one bank, because it uses one AXI master netlist
  for every port. The Verilator testbench reaches into internal signals
  and cannot run on a netlist.
- The response queues (4 x 256 bits) and SRSP FIFOs (2 x 256 bits) of the
  core adapters stay in flops under `cl2_ram_1r1w`, because the smallest
  two-port macro takes more area for them. Merging each adapter's four
  response queues into one 16 x 256 array would map to macros.
