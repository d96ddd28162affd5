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
| `syn/` | SDC, OpenROAD flow configs, macro-mapped RAM wrappers for synthesis |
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
| `make synth` | OpenROAD flow synthesis of the full design with one module per bank, slow-corner timing and a per-module cell table (outside CI) |
| `make place` | the full-size bank netlist of `make synth`, placed and buffered, timed with placement parasitics (outside CI) |
| `make pnr` | the stock layout flow unit by unit at reduced sizes (the two-bank build is past what one 24 GiB machine routes), with setup and hold at both corners and router DRC checked per unit (outside CI) |
| `make gatesim` | one-bank netlist from reset with X in Icarus, control outputs checked, and a short directed run (outside CI) |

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
| data-array bandwidth on uniform random hits across four banks | at least 90% | 91.6%, none snooped | `top.throughput` |
| the same with every line evicted after its grant | at least 90% | 65.7%, listed below | `top.throughput_evict` |
| reads in flight per AXI port, dirty streaming misses, 86-cycle memory | 43 (requirements' sizing), checked at 90% | 24.5 and 24.3, listed below | `top.dr11_dirty_stream` |
| snooped hit, request valid to first data beat, owner answering at once | none | 35 (owner without data), 28 (with data) | `top.snooped_hit` |
| loaded hit at one bank, worst | at most 96 | 67 (reads with Evicts), 63 (stores with WriteBacks) | `bank.loaded_hit` |
| hit latency at the bank, P0 to first beat | 8 | 7 predicted, 8 otherwise | `bank.hit_latency` |

`make coverage` counts Verilator's line and branch points over `rtl/` for
every unit and bank test and the top-level tests on the small geometries
(326 tests in 53 builds): 4064 of 4064 lines and 1584 of 1584 branches
after the 26 excluded lines of `dv/tests/cases/coverage_exclusions.tsv`,
each with its reason (99.5% of lines and 99.9% of branches without the
exclusions, on the tree before the last merges). Every cover point of the
test plan is hit. Verilator places no point on a continuous assignment
without a conditional operator and counts no toggles, so these figures say
which blocks and arms ran, not which conditions were seen both ways.
`make formal` proves exclusive directory ownership by k-induction (depth 3)
and runs the bank and AXI master checks as bounded checks (depth 14 and
10). `doc/verification.rst` has the details.

A whole `.ci/run` from a fresh clone (lint, elab, 38 mutants, 355 tests,
coverage over 326 tests, formal) took 21 min 12 s on an otherwise idle
8-core machine.

`make model` (outside CI) explores the whole state space of every run: the
message model at two cores and two lines (206,833 states), at three cores and
two lines with two requesters active (2,292,167 states, 199 s), and at two
cores with the I/O port and maintenance (3,037,497 states, 245 s), and the
pipeline model. What the cuts leave out is in `doc/protocol_model.rst`.

The mutant table holds 38 rows that CI runs. Rows M06, M08, M12, M19 and
M23 left it because their lines are gone. M38 (the reset value of the prefetcher's table
valid bits) is waived: the prefetcher clears those bits in every cycle its
core is disabled, and `PF_CTRL.ENABLE` resets to 0, so the reset value is
overwritten before any training.

## Known issues

- `top.mnt_corner_by_way` (b4s4, seed 109) fails: a clean by set and way
  ends at cycle 119 (line 0x4e200, bank 0, set 0) while a victim of the same
  set, allocated before the operation was taken, sends its last W beat at
  cycle 125. The victim entry retires when its last W beat enters the AXI
  master's W queue, which is the point rule 16 of the protocol model uses,
  while the Maintenance section of `doc/interface.rst` ends the operation at
  the last W beat accepted on the AXI port. Neither point is the write's B,
  after which memory is current for an agent outside the L2.
- A bank's full prefetch queue holds the cores' lines in their generators
  for up to 15 cycles before it drops them, so a core's prefetch line can
  now wait up to 128 cycles for its bank, and more windows may be dropped
  for busy job slots under heavy load.
- `top.dr11_dirty_stream` (full, seed 131) fails: with every miss evicting a
  dirty line and an 86-cycle memory, each AXI port holds 24.5 reads in
  flight against the 38.7 checked (90% of the 43 that the requirements
  derive), 0.28 lines per cycle. The banks take 0.14 misses per cycle each
  while the cores wait for REQ credits, so the request side, not the MSHRs
  or the AXI ports, sets the rate.
- `top.throughput_evict` gives 65.7% of the data-array bandwidth when every
  line is evicted after its grant. The Evicts back up behind the two SRSP
  credits, which now take two more cycles to reach the writeback slot
  through the registered crossbar.
- `top.loaded_hit_io_eight` fails: with the I/O master keeping eight reads
  open to the loaded bank an I/O read takes 150 cycles, because the port's
  reads are served one per turn of the bank's service order. The loaded-hit
  figure of `doc/interface.rst` counts two open I/O reads.
- When both banks of a port miss in one cycle the second ARVALID comes 9
  cycles after its request, one over the target, since ARVALID, ARID and
  ARADDR leave a port register (`top.dr13_two_bank_misses` checks the
  first at 8 and the second one cycle later).
- A grant answered ECC_ERR takes the core out of the directory in a repair
  pass. Until it is done, misses and maintenance operations in the line's
  set replay, so a stream of hits in one set could delay a miss. The repair
  queue holds four entries, and only an assertion checks that it never
  overflows. For about 10 cycles a hit that needs no snoop can still see the
  core in the directory and be answered DataShared.
- An uncorrectable word read from a victim RAM is not reported (the
  decoder's double-error flag is unused there).
- The MSHR tables stay in flops. They are read at P0 with an index known one
  cycle before, and a RAM needs it two cycles before.
- The I/O port keeps 16 read slots, so a read stream falls below the channel
  rate beyond about 24 cycles of bank latency, and one-line writes that all
  use one AWID reach only 0.083 lines per cycle because each waits for the
  one before.
- Only a new ReadShared merges, and only onto the chain tail. A ReadShared
  behind a chained waiter, or a replayed one, waits in the chain.
- A dirty victim entry whose memory write has started does not hand its data
  over. The miss reads memory after the write completes.
- A core cannot be reset alone while the L2 runs.
- A random test's stimulus can change when local variables are added to
  its task, so a listed seed may stop reproducing its case after an
  unrelated testbench edit.
- `make formal` proves directory ownership by k-induction. The bank
  hit-latency and AXI master checks in CI are bounded (depth 14 and 10);
  the depth-14 bank check reaches no hit, so the hit-latency bound itself is
  checked only by the depth-24 run outside CI (`python3 scripts/formal.py
  --all`, about an hour). The bank runs with 32 MSHRs, not four, and
  without ECC and atomics. `doc/verification.rst` lists what is assumed.
- Timing is not met. Bank 0 synthesized alone at 512 sets
  (`bash syn/synth.sh 4 bank`, slow corner, before placement, 40% of the
  cycle on every port) has a worst setup slack of -487 ps (TNS -166 ns):

  | slack | levels | start to end |
  | ---: | ---: | --- |
  | -487 ps | 36 | input `ctl_part_mask` to the data array's sub-bank row registers |
  | -370 ps | 32 | input `axm_r_mshr` to the MSHR forwarding line |
  | -352 ps | 32 | input `axm_r_mshr` to the arbiter's `bank_src_ok` |
  | -280 ps | 39 | `pipe_p4_line` to the data array's sub-bank write enables |
  | -251 ps | 39 | `pipe_p4_line` to the MSHR's `ar_need_q` |
  | -192 ps | 12 | input `axm_r_mshr` to output `bank_rspd_valid` (straight through) |
  | -135 ps | 30 | input `ctl_scrub_interval` to the scrubber |

  The partition masks and the scrub interval are static configuration and
  can be registered at the bank inputs without latency. That run used the
  RTL before the port registers, the bank split and the RAM moves of this
  release. The port logic was last timed after placement on older RTL
  (SRSP data path -3526 ps); the SRSP, response and AXI input paths named
  there now start or end at registers, and have not been re-timed.
- `make synth` did not finish on the full design. Bank 0 synthesized in
  30 min (248,531 cells, 35,347 flops, 117 macros), but the rest of the
  design with the banks as black boxes was killed at 12.2 GB while the
  machine also ran test builds, so there is no full-design timing and no
  full cell table from this release. Yosys alone, on each unit flattened and
  mapped with the `syn/rtl` RAM wrappers, counts the units whose storage
  moved into RAMs as follows (cells / flops):

  | unit | before | after |
  | --- | ---: | ---: |
  | `cl2_victim` | 33,311 / 4,985 | 17,488 / 2,566, plus 26 register-file macros |
  | `cl2_wbslot` | 22,532 / 5,080 | 4,374 / 993, plus 12 macros |
  | `cl2_snoop` | 14,857 / 2,998 | 9,194 / 1,486, plus 2 macros |
  | `cl2_mshr` | 46,984 / 7,539 | 46,851 / 7,571 (tables still in flops) |
- `make pnr` now runs the stock flow unit by unit from `syn/config_unit.mk`
  and `syn/cl2_unit.sdc` (`cl2_core_adapter`, `cl2_xbar`, `cl2_regs` and
  `cl2_io_port` at 2 banks and 128 sets, `cl2_axi_master` for one bank,
  `cl2_prefetch` at 2 banks, `cl2_bank` at 2 banks and 32 sets) and fails
  for any unit not run. Only `cl2_core_adapter` was started (23,082 cells,
  setup +296 ps and hold -0.025 ps after global route) and stopped in
  detailed routing with 5,213 violations after the first iteration, so no
  unit has passed. `make place` (the full-size bank netlist placed) has not
  run since it was changed.
- `make gatesim` runs its own Verilog testbench (`syn/gate_tb.v`) in Icarus:
  reset from X, every control output known and low in reset, a register
  read, a miss, a snooped hit and a second miss. The RTL run passes (579
  checks). The netlist run did not finish, because the flat generic
  synthesis of the one-bank build went past 19 GB. The Verilator testbench
  reaches into internal signals and cannot run on a netlist.
- The response queues (4 x 256 bits) and SRSP FIFOs (2 x 256 bits) of the
  core adapters stay in flops under `cl2_ram_1r1w`, because the smallest
  two-port macro takes more area for them. Merging each adapter's four
  response queues into one 16 x 256 array would map to macros.
- The Reset section of `doc/interface.rst` says every AXI ready output is low
  in reset, while an unused memory port ties its ready outputs high.
