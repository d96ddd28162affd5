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

  I/O AXI4 slave port: cl2_io_decerr (the I/O-coherent port is not built yet)
```

## Features

| feature | state |
| --- | --- |
| eight five-channel core ports with credits and link-ready levels | built |
| bank hash, 1, 2 or 4 banks by parameter, age-ordered crossbar | built |
| tag and directory pipeline, 12-cycle hit, way predictor, pLRU with partition masks | built |
| 32 MSHRs per bank with chains and wake-ups, completion tracker, snoop engine, victim buffer, writeback slots | built |
| secondary-miss merging of ReadShared before the first grant, victim data handed to a waiting miss | built |
| data array with SECDED per 64 bits | built |
| two AXI4 master ports with ID table, write-address hazard table, SLVERR and DECERR recovery | built |
| APB4 register block (ID, build, partition masks, error log, interrupts) and C header `sw/cl2_regs.h` | built |
| I/O-coherent AXI4 slave port | not built, the slave answers DECERR |
| far atomics | ALU built and unit tested (`rtl/bank/cl2_amo_alu.v`), not wired, AMOs answer UNSUPP |
| prefetcher, maintenance, flush, scrubber, performance counters | not built |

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
make lint elab mutants test
```

It needs Verilator 5.052 or later, slang, Yosys with `read_slang`, Python 3
and a C++ compiler. `.ci/run` installs what is missing from Debian's packages
and then runs this command.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default build and the build with every option left out |
| `make test` | every unit, bank and top-level testbench in `dv/`, each test on a fixed seed, with assertions on |
| `make elab` | Yosys reads the whole design (both builds) and fails on latches, loops, undriven or multiply driven nets |
| `make mutants` | applies each row of `dv/tests/cases/mutants.tsv` (deliberate test bugs) to a copy and runs its test |
| `make model` | rumur on `model/` (outside CI, installs rumur) |
| `make synth` | OpenROAD flow synthesis of the full design with one module per bank, slow-corner timing and a per-module cell table (outside CI) |
| `make place` | one bank with all port logic, placed and buffered, timed with placement parasitics (outside CI) |
| `make pnr` | the two-bank, 128 KiB-per-bank layout build (outside CI) |

`bash syn/synth.sh 1` synthesizes one bank with every port, the crossbar and
the AXI master at full size as one flat module, and `bash syn/synth.sh 1
units` keeps every unit as its own module for the cell table below. Flow jobs
take several GiB each, so run one at a time.

A single bench or test runs with `python3 scripts/run_tests.py dv/bank` or
`python3 scripts/run_tests.py --filter top.targets dv/top`.

## Measured results

All figures are clock cycles counted inside the simulation. Each names the
test that measured it; every test runs under `make test`.

| figure | target | measured | test |
| --- | --- | --- | --- |
| unloaded hit, request valid to first data beat | 12 | 12 (11 when the predicted way's early read is used) | `top.targets` |
| request to ARVALID on a miss | at most 8 | 8 | `top.targets` |
| two banks of one port missing in one cycle, first and second ARVALID | at most 8 | 8 and 9 | `top.dr13_two_bank_misses` |
| first R beat to first core data beat (forwarded fill) | at most 3 | 3 | `top.targets` |
| loaded hit, eight cores saturating one bank, worst | at most 96 | 62 (reads with Evicts), 63 (stores with WriteBacks), one bank without the I/O port | `bank.loaded_hit` |
| hit bandwidth of one bank under that load | at least 90% | 92% (reads), 98% (stores) | `bank.loaded_hit` |
| hit latency at the bank, P0 to first beat | 8 | 7 predicted, 8 otherwise | `bank.hit_latency` |

`make model` (outside CI) checks the protocol model with two cores and two
lines over its whole state space, and with three cores and two lines to a
depth of 24 rules. The pipeline model runs to completion. States and times
are in `doc/protocol_model.rst`.

## Timing and cells

Timing is taken at the ASAP7 slow corner (SS, 0.63 V, 100 °C) against the
1739 ps clock. Every port has its own minimum and maximum delay in
`syn/cl2.sdc`, with 40% of the cycle outside the block. The only paths from
an input port to an output port are the four APB handshake paths listed
there, and the timing scripts fail on any other.

| figure | target | measured | command |
| --- | --- | --- | --- |
| worst setup slack, full 2 MiB design, before placement | 0 ps or more | -2336 ps | `make synth` |
| worst setup slack, one bank and all port logic, before placement | 0 ps or more | -2286 ps | `bash syn/synth.sh 1` |
| worst setup slack, the same after placement and buffering | 0 ps or more | -3526 ps | `make place` |
| cells of the full 2 MiB design | | 1,255,341 (186,393 flops, 368 macros), of which the port logic 421,997 | `make synth` |

The cells and flops of one bank and of the port logic at full size come from
`bash syn/synth.sh 1 units`. The macro column counts SRAM macros, which are
included in the cells.

| part | module | instances | cells | flops | macros |
| --- | --- | ---: | ---: | ---: | ---: |
| bank | `cl2_mshr` | 1 | 53,435 | 6,910 | 0 |
| bank | `cl2_victim` | 1 | 40,073 | 4,473 | 0 |
| bank | `cl2_bank_pipe` | 1 | 25,922 | 3,192 | 0 |
| bank | `cl2_wbslot` | 1 | 23,285 | 4,568 | 0 |
| bank | `cl2_snoop` | 1 | 16,932 | 2,998 | 0 |
| bank | `cl2_ram_sp` | 5 | 10,607 | 2,790 | 64 |
| bank | `cl2_bank_rows` | 1 | 9,499 | 1,926 | 0 |
| bank | `cl2_data_array` | 1 | 9,171 | 1,122 | 0 |
| bank | `cl2_ctrack` | 1 | 8,097 | 1,038 | 0 |
| bank | `cl2_bank_rsp` | 1 | 5,184 | 577 | 0 |
| bank | `cl2_bank_arb` | 1 | 3,735 | 123 | 0 |
| bank | `cl2_secded_dec` | 8 | 3,664 | 0 | 0 |
| bank | `cl2_ram_1r1w` | 4 | 3,240 | 743 | 28 |
| bank | `cl2_plru` | 1 | 179 | 0 | 0 |
| bank | total | | 213,023 | 30,460 | 92 |
| port | `cl2_rsp_queue` | 8 | 53,971 | 10,888 | 0 |
| port | `cl2_srsp_fifo` | 8 | 47,680 | 9,168 | 0 |
| port | `cl2_axi_master` | 1 | 29,038 | 4,205 | 0 |
| port | `cl2_core_adapter` | 8 | 28,641 | 7,504 | 0 |
| port | `cl2_xbar` | 1 | 7,238 | 275 | 0 |
| port | `cl2_regs` | 1 | 2,792 | 507 | 0 |
| port | `cl2_top` | 1 | 1,138 | 77 | 0 |
| port | total | | 170,498 | 32,624 | 0 |

## Known issues

- The I/O-coherent port is not built. The AXI slave port answers DECERR, so
  the loaded-hit target with the I/O port and the I/O corner case (partial
  write to a line dirty in an L1) are not measured.
- The far-atomic ALU is not wired into the banks. Every AMO is answered with
  AmoResult and status UNSUPP, and the corner case of an AMO to a line held
  exclusive by a core is not run.
- The prefetcher, maintenance operations, full flush, ECC scrubber and
  performance counters are not built. DR-06 and the maintenance part of DR-07
  are not covered.
- Only a new ReadShared merges, and only onto the chain tail. A ReadShared
  behind a chained waiter, or a replayed one, waits in the chain.
- A dirty victim entry whose memory write has started does not hand its data
  over. The miss reads memory after the write completes.
- A snooped hit replays to read the data array after its snoop instead of
  reading into a line buffer at P4 (DR-14), so it costs a second read window.
- The four-bank throughput test and the top-level loaded-hit test are not
  written. Both figures above come from one bank.
- ECC errors are not injected at bank or top level, and the double-bit error
  on a dirty victim corner case is not run. Only the data array's unit test
  injects errors.
- Only one bank error event is reported per cycle. A second event in the
  same cycle is lost from the log and counters.
- In the AXI master an AR held for an outstanding write to its line also
  holds back the younger ARs of the same bank.
- A core cannot be reset alone while the L2 runs.
- The three-core protocol model runs to a depth of 24 rules only, because
  the full state space takes more than five minutes.
- Coverage and formal targets are not set up yet.
- Timing is not met. Before placement every failing endpoint is on the
  bank's path from the registered hit way at P4 to the data array macros:
  -2336 ps and 787 endpoints per bank in the full design (`make synth`),
  -2286 ps with one bank (`bash syn/synth.sh 1`). Every other path meets,
  the closest being `mem_axi_bid` into the AXI master's AR queues (92 ps).
- After placement and buffering (`make place`) the worst slack is -3526 ps
  and most paths between units fail. The placement is neither timing- nor
  routability-driven, to keep the run inside an hour, so the core adapters
  end up far from the bank on an 827 µm die. The worst groups are SRSP data
  from the adapters through the crossbar into the writeback slots
  (-3526 ps), the bank pipeline to the data array (-3158 ps), the data
  array's own ECC check (-2956 ps), the SRSP take handshake between the
  adapters and the crossbar (-2328 ps), the bank pipeline into the snoop,
  MSHR and victim tables (about -2000 ps), RSP data from the bank into the
  adapters (-1821 ps) and the AXI inputs into the AXI master (-1374 ps).
- When both banks of one AXI port miss in the same cycle the second AR
  issues in cycle 9, one cycle past the target, because ARVALID comes from
  the master's port register behind the bank's own AR register.
- `make synth` synthesizes bank 0 on its own and the rest of the design
  with the banks as black boxes, and times the two netlists together. The
  whole design in one Yosys run reached 10.3 GiB and was stopped by the
  shared machine's memory limit. Until the bank number becomes a tie-off
  input, banks 1 to 3 are timed with bank 0's netlist.
- The two-bank layout build of `make pnr` has about 628,000 cells, too many
  to route here within an hour, so `make pnr` has not run. Most of them are
  flop storage and the enable and read muxes around it, since the flow uses
  no clock gating (see the table above). Unit-by-unit layout configs are
  not written.
- CI (`.ci/run`) took 18 minutes on an 8-core machine, longer than the ten
  minutes aimed at. Most of it is building the top-level testbench in four
  variants and the 30 mutant builds.
- Counterexamples 1 and 2 of the Murphi models (`dv/tests/cases/model_cex_1.txt`
  and `model_cex_2.txt`) have no directed test of their own. The first was a
  fault in the model's inclusion check, the second is covered only by random
  traffic through directory row forwarding. Counterexample 3 is
  `bank.reserved_way_hit`.
- `cl2_fifo` is a library FIFO with its own test that no unit uses yet.
