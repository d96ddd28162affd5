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
| bank hash, 1, 2 or 4 banks by parameter, age-ordered crossbar over the cores and the I/O port, prefetches only in request slots no other source can use | built |
| tag and directory pipeline, 12-cycle hit, way predictor, pLRU with partition masks | built |
| 32 MSHRs per bank with chains and wake-ups, completion tracker, snoop engine, victim buffer, writeback slots | built |
| secondary-miss merging of ReadShared before the first grant, victim data handed to a waiting miss | built |
| data array with SECDED per 64 bits | built |
| two AXI4 master ports with ID table, write-address hazard table, SLVERR and DECERR recovery | built |
| APB4 register block (ID, build, partition masks, error log, interrupts) and C header `sw/cl2_regs.h` | built |
| I/O-coherent AXI4 slave port | port built and wired to the crossbar as source 8 (`HAS_IO`), the banks do not serve I/O operations yet |
| far atomics | ALU built and unit tested (`rtl/bank/cl2_amo_alu.v`), not wired, AMOs answer UNSUPP |
| prefetcher | built and wired to the crossbar as source 9 (`HAS_PREFETCH`), the banks do not report misses or serve prefetches yet |
| maintenance, flush, scrubber, performance counters | not built |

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
| `make synth` | OpenROAD flow synthesis and slow-corner timing of the full design (outside CI) |
| `make pnr` | the two-bank, 128 KiB-per-bank layout build (outside CI) |

A single bench or test runs with `python3 scripts/run_tests.py dv/bank` or
`python3 scripts/run_tests.py --filter top.targets dv/top`.

## Measured results

All figures are clock cycles counted inside the simulation. Each names the
test that measured it; every test runs under `make test`.

| figure | target | measured | test |
| --- | --- | --- | --- |
| unloaded hit, request valid to first data beat | 12 | 12 (11 when the predicted way's early read is used) | `top.targets` |
| request to ARVALID on a miss | at most 8 | 7 | `top.targets` |
| two banks of one port missing in one cycle, first and second ARVALID | at most 8 | 7 and 8 | `top.dr13_two_bank_misses` |
| first R beat to first core data beat (forwarded fill) | at most 3 | 3 | `top.targets` |
| loaded hit, eight cores saturating one bank, worst | at most 96 | 62 (reads with Evicts), 63 (stores with WriteBacks), one bank without the I/O port | `bank.loaded_hit` |
| hit bandwidth of one bank under that load | at least 90% | 92% (reads), 98% (stores) | `bank.loaded_hit` |
| hit latency at the bank, P0 to first beat | 8 | 7 predicted, 8 otherwise | `bank.hit_latency` |

`make model` (outside CI) checks the protocol model with two cores and two
lines over its whole state space, and with three cores and two lines to a
depth of 24 rules. The pipeline model runs to completion. States and times
are in `doc/protocol_model.rst`.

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
- Timing is not met. `bash syn/synth.sh 1` (one bank and all port logic at
  full size, slow corner, before placement) gives a worst setup slack of
  -2416 ps, on the path from the registered hit way at P4 to the data array
  macros' address pins (about 800 ps of logic plus unbuffered fan-out to 60
  macros). Other failing paths: crossbar grant to the bank arbiter's response
  slot count (-155 ps) and `mem_axi_bid` to `mem_axi_arvalid` (-254 ps).
- `make synth` on the full 2 MiB design ran out of memory on a shared
  machine and has not produced a report. The two-bank layout build has about
  628,000 cells, too many to route here, and unit-by-unit layout configs are
  not written, so `make pnr` has not run.
- CI (`.ci/run`) took 18 minutes on an 8-core machine, longer than the ten
  minutes aimed at. Most of it is building the top-level testbench in four
  variants and the 30 mutant builds.
- Counterexamples 1 and 2 of the Murphi models (`dv/tests/cases/model_cex_1.txt`
  and `model_cex_2.txt`) have no directed test of their own. The first was a
  fault in the model's inclusion check, the second is covered only by random
  traffic through directory row forwarding. Counterexample 3 is
  `bank.reserved_way_hit`.
- `cl2_fifo` is a library FIFO with its own test that no unit uses yet.
