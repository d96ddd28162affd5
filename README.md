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

The table lists what the RTL in this repository contains.

| feature | state |
| --- | --- |
| eight five-channel core ports with credits and link-ready levels | built |
| four banks (1, 2 or 4 by parameter), bank hash, crossbar | built |
| tag and directory pipeline, pLRU with partition masks, way predictor | built |
| 32 MSHRs per bank, completion tracker, snoop engine, victim buffer | built |
| data array with SECDED per 64 bits | built |
| two AXI4 master ports with out-of-order completion and error recovery | built |
| APB4 register block (ID, build, partition masks, error log, interrupts) | built |
| I/O-coherent AXI4 slave port | not built, the port answers DECERR |
| far atomics | ALU built and unit tested, not yet wired, AMOs answer UNSUPP |
| prefetcher, maintenance, flush, scrubber, performance counters | not built |

## Running

The test command is:

```
make lint test elab
```

`make model` runs the Murphi protocol models (it installs rumur from Debian's
packages). `make mutants` runs the mutant table. `make synth` and `make pnr`
are not set up yet.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default build and the build with every option left out |
| `make test` | every unit, bank and top-level testbench in `dv/`, each test on a fixed seed |
| `make elab` | Yosys reads the whole design and fails on latches, loops, undriven or multiply driven nets |
| `make model` | rumur on `model/` |

## Measured results

## Known issues
