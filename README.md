# Chalcocite-L2

Chalcocite-L2 is a shared, inclusive L2 cache for eight RISC-V application
cores. It holds 2 MiB in four banks of 512 sets and 16 ways with 64-byte
lines, and keeps a precise MESI directory (an 8-bit sharer vector and an
owner per line). It runs from one 575 MHz clock. The RTL is Verilog-2005 and
the testbenches are SystemVerilog for Verilator. The specification is in
`doc/`: `interface.rst` (ports, messages, registers, reset),
`architecture.rst`, `protocol_model.rst`, `design_review.rst` and
`verification.rst` (coverage, formal checks and sign-off).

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
| eight five-channel core ports with credits, bank hash, 1, 2 or 4 banks by parameter, age-ordered crossbar over the cores and the I/O port | built |
| tag and directory pipeline with a 12-cycle hit, way predictor in the pLRU RAM row, pLRU with partition masks | built |
| 32 MSHRs per bank with chains, secondary-miss merging and back-invalidation, 32-entry completion tracker, victim buffer and one writeback slot per core | built |
| snoop engine with cache-to-cache forwarding from the writeback slot or line buffer | built |
| data array with sub-banks, critical half first and SECDED per 64 bits, merge path for AMOs, I/O partial writes and scrubbing | built |
| two AXI4 master ports with ID table, write-address hazard table and SLVERR and DECERR recovery | built |
| APB4 register block, error log, performance counters, C header `sw/cl2_regs.h` | built |
| I/O-coherent AXI4 slave port with same-ID write ordering, reads that snoop dirty L1s, full-line writes that invalidate and partial writes merged under ownership (`HAS_IO`) | built |
| per-core stride and stream prefetcher throttled by MSHR occupancy (`HAS_PREFETCH`) | built |
| far atomics, the nine A-extension operations in 32 and 64 bits (`HAS_ATOMICS`) | built |
| clean and clean-and-invalidate by address and by set and way, full flush under traffic with progress and interrupt | built |
| ECC scrubber in the banks' maintenance slots (`HAS_ECC`), counters (`HAS_COUNTERS`) | built |

## Building and testing

The test command is `make lint elab mutants test coverage formal`. It needs
Verilator 5.052 or later, slang, Yosys with `read_slang`, SymbiYosys with
the bitwuzla and yices solvers, Python 3 and a C++ compiler. `.ci/run`
installs what is missing from Debian's packages and then runs the targets.
Debian has no SymbiYosys, bitwuzla or yices package, so these must be
installed beforehand, and `.ci/run` stops when one is missing. A single
bench or test runs with `python3 scripts/run_tests.py dv/bank` or
`python3 scripts/run_tests.py --filter top.targets dv/top`.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default build and on the build with every option left out |
| `make elab` | Yosys reads both builds and fails on latches, loops, undriven or multiply driven nets |
| `make test` | every unit, bank and top-level test on its fixed seed, with assertions on |
| `make mutants` | each row of `dv/tests/cases/mutants.tsv` applied to a copy and run against its test |
| `make coverage` | line, branch, cover-point and covergroup coverage of the unit, bank and small top-level tests |
| `make formal` | the SymbiYosys checks of `dv/formal/checks.tsv` marked for CI |
| `make model` | rumur on the Murphi models, outside CI (installs the `rumur` package) |
| `make synth` | the full-size design synthesized unit by unit with the stock OpenROAD flow, joined and timed at the slow corner (`UNITS` times named units alone), outside CI |
| `make place` | the full-size bank placed and timed with placement parasitics, outside CI |
| `make pnr` | the two-bank build laid out entry by entry and signed off at WC and BC, outside CI |
| `make gatesim` | the one-bank, four-set netlist simulated in Icarus from X through reset, outside CI |

The synthesis and layout targets need the OpenROAD flow scripts in
`FLOW_HOME`. `make pnr` lays out the bank and the I/O port by their
sub-units, and the bank's pipeline, its MSHR file and the I/O port's write
half are split once more by theirs. The I/O read side is laid out with 16
read bursts instead of 64. The list and the reasons are under Sign-off in
`doc/verification.rst`.

## Measured results

Cycle figures are counted in simulation. Every simulation, coverage, mutant
and formal figure comes from the `.ci/run` of rtl/ tree `bd85ee6`. The proofs
and their assumptions, and the synthesis, layout, gate-level and CI records,
are in `doc/verification.rst`.

| figure | target | measured | test or target | rtl/ tree |
| --- | --- | --- | --- | --- |
| unloaded hit, request valid to first data beat | 12 | 12 (11 with the predicted way's early read) | `top.targets` | `bd85ee6` |
| miss, request to ARVALID | at most 8 | 8 | `top.targets` | `bd85ee6` |
| miss, both banks of one port in one cycle, second ARVALID | at most 8 | 9 | `top.dr13_two_bank_misses` | `bd85ee6` |
| first R beat to first core data beat | at most 3 | 3 | `top.targets` | `bd85ee6` |
| loaded hit, eight cores saturating one bank with read hits | at most 96 | 55 | `top.loaded_hit` | `bd85ee6` |
| loaded hit with an I/O master reading the bank (16, 8 and 1 ARIDs) | at most 96 | 61 (cores), 64 (I/O reads) | `top.loaded_hit_io`, `_eight`, `_one_id` | `bd85ee6` |
| loaded hit with an I/O master reading and writing lines of the bank (seeds 153, 1153, 2153) | at most 96 | 143, 128, 128 (cores), 218 (I/O reads), 441 (I/O writes to B) | `top.loaded_hit_io_write` | `bd85ee6` |
| loaded hit while flushes walk the banks, four sets | at most 96 | 725, 1171, 974 | `top.loaded_hit_flush` | `bd85ee6` |
| loaded hit with the scrubber at an interval of 16 cycles | at most 96 | 120, 106, 171 | `top.spec_loaded_hit_scrub` | `bd85ee6` |
| loaded hit while one core writes back shared lines | at most 96 | 165, 195, 174 | `top.spec_loaded_hit_shared` | `bd85ee6` |
| loaded hit at one bank, and share of the data-array bandwidth | at most 96 | 59 and 100% | `bank.loaded_hit` | `bd85ee6` |
| hit at the bank, P0 to first beat | 8 | 8 (7 predicted) | `bank.hit_latency` | `bd85ee6` |
| data-array bandwidth, uniform random hits across four banks, 20,000 cycles | at least 90% | 92.2%, and 92.3% with every line evicted | `top.throughput`, `top.throughput_evict` | `bd85ee6` |
| reads in flight per AXI port, streaming misses with dirty or clean victims | 43, checked at 90% | 42.3 and 42.6 (dirty), 42.8 and 43.1 (clean) | `top.dr11_dirty_stream`, `top.dr11_clean_stream` | `bd85ee6` |
| one-line I/O reads in flight at the I/O port | 43, checked at 90% | 49.0 | `top.io_read_stream` | `bd85ee6` |
| snooped hit, owner answering at once | none | 35 without data, 28 with data | `top.snooped_hit` | `bd85ee6` |
| lines and branches covered, after 26 excluded lines | at least 90% | 100% | `make coverage` | `bd85ee6` |
| cover points and covergroup bins hit | all, or listed with a reason | 10 of 10, 712 of 714 bins | `make coverage` | `bd85ee6` |
| mutants killed | all but at most 2 waived | 34 of 35 killed, M38 waived | `make mutants` | `bd85ee6` |
| formal checks in CI | all as expected | 15 of 15 | `make formal` | `bd85ee6` |
| protocol model, three cores and two lines | no error | whole state space, 2,292,167 states | `make model` | none, model only |
| setup slack at the full geometry, slow corner, before placement | at least 0 | bank -287 ps, I/O port -28 ps, core adapter +120 ps, other units met | `make synth` | `bd85ee6`, `8acc373`, `e8b76bd` |
| layout entries signed off | 53 of 53 | 3 on the current tree, 21 on earlier trees, their units unchanged since | `make pnr` | as listed |
| control outputs known after reset from X, and one test on the netlist | pass | 591 of 591 checks | `make gatesim` | `bd85ee6` |

## Known issues

- Under `top.loaded_hit_flush` readers parked behind a snoop of their line are replayed one at a time, and on rtl/ tree `6f9bf55` the first waited about 413 cycles for its read window while new hits kept the bank busy, which breaks the 131-window bound, because the arbiter rule behind it is not yet found.
- `top.loaded_hit_io_write`, `top.loaded_hit_flush`, `top.spec_loaded_hit_scrub` and `top.spec_loaded_hit_shared` (three seeds each, listed failures) still exceed 96 cycles, because hits that meet an operation of their own line wait for it (bounds under Worst hits under load in `doc/architecture.rst`) and chained readers replay one at a time.
- `make model` fails its five-minute limit for `protocol_2core_system` and `protocol_3core` on a loaded machine, because both need 6 to 8 minutes there (each passes without the limit).
- The MSHR read wait (at most 4(k + 1) windows, k at most 34) is checked only in simulation by `cl2_mshr_wait_chk`, because no proof of it was made.
- `cl2_xbar` was laid out on `ce028dc` (unchanged since) with DRC 0 and every net routed, and misses WC setup by 3.5 ps on its first attempt.
- `cl2_ctrack` misses WC setup by 342.7 ps on its first layout attempt, because its paths were not yet cut (Layout in `doc/verification.rst`).
- Seven new leaves (`cl2_bank_config`, `cl2_pipe_issue`, `cl2_pipe_respond`, `cl2_bank_buffer`, `cl2_pipe_write`, `cl2_io_head`, `cl2_bank_arb`) stopped in their first layout attempt, and their floorplan settings have not been run yet.
- Five `cl2_bank_match` outputs (`merge_hit_p4`, `merge_mshr_p4`, `snooper_hit_p4`, `snooper_p4`, `vic_hit_p4`) must be registered before match can meet its neighbours' budgets in `syn/cl2.sdc`.
- `cl2_mshr` still holds logic between its sub-units and is over the house limit, because its split was not done on this tree.
- The new pipeline, bank, I/O and arbiter leaves and the reader marks have not been synthesized or laid out, and `syn/flow.sh` is 555 lines against the 300 asked for.
- At full size the I/O write-slot arrays (4 x 256 bits a bank) stay in flops under the synthesis RAM wrapper, because they are below its macro break-even.
- The second ARVALID of two banks of one port missing in one cycle comes 9 cycles after its request, one over the target, because ARVALID, ARID and ARADDR leave a port register.
- A by-way maintenance operation can report BUS_ERR, and a flush can set `FLUSH_ERR`, for a failed write of another line, because the write fence takes errors over the whole time it is open.
- A flush waits per bank only for the writes that the bank handed over before its own walk ended, and a by-way operation on a way that a miss has taken ends OKAY without cleaning the line the miss installs, as the Maintenance and Flush sections of `doc/interface.rst` allow.
- A core's prefetch line can wait up to 128 cycles for its bank, and windows may be dropped under heavy load, because a full prefetch queue holds lines in their generators for up to 15 cycles before dropping them.
- After a grant answered ECC_ERR, misses and maintenance operations in the line's set replay until the directory repair is done, so a stream of hits in one set could delay a miss.
- For about 10 cycles after an ECC_ERR grant, a hit that needs no snoop can still see the core in the directory and be answered DataShared.
- One-line I/O writes that all use one AWID reach 0.083 lines per cycle (0.492 with eight AWIDs), because each waits for the completion of the one before (I/O port in `doc/architecture.rst`).
- The I/O read side keeps the addresses, links and age matrices of 64 bursts and 128 lines in flops (about 14,000 by estimate), which have not been synthesized at the full size.
- The MSHR tables stay in flops, because they are read at P0 with an index known one cycle before, and a RAM needs it two cycles before.
- Only a new ReadShared merges, and only onto the chain tail, so a ReadShared behind a chained waiter, or a replayed one, waits in the chain.
- A dirty victim entry whose memory write has started does not hand its data over, so the miss reads memory after the write completes.
- A core cannot be reset alone while the L2 runs.
- The snoop engine picks from one rotation over all cores, so a decided snoop of a slowly answering core can be passed by that core's later snoops for as long as other cores' snoops move the rotation past it (`top.snoop_order_b1`, a listed failure: 18 later snoops went first and the snoop waited 6,348 cycles), because the pick keeps no order per core and its wait has no bound.
- A CompAck sent before its grant has reached the core releases the tracker entry that the grant reserved, and the grant then leaves a tracker hold that delays snoops of its line to that core until the entry is used again, because the interface gives no handling for a CompAck that answers no grant.
- The release of the synchronized reset meets its budget only for the two-bank layout build under the reset tree estimated by `make pnr`, and at the default build's estimated 1,600 um die it reaches the units' `rst_n` pins 360 ps after the 40% that their layouts assume (Reset release in `doc/verification.rst`), because one unregistered net spans the die.
- The by-way end check of `dv/top/cl2_mnt_tests.svh` still reads the tags through a back door to tell which lines of the set were out of the tags at the take, and allows 64 cycles for a miss to install, because the ports do not show which line a miss evicts or when it installs.
- The reference model accepts either grant for a ReadShared whenever it is coherent, so random traffic cannot catch a snooped ReadShared granted DataUnique after its owner gave the line up, and only `top.snoop_shared_resp_i` and `bank.snooped_rs_gone` check that grant.
- Two covergroup bins (a reset while a prefetcher job or request is busy) are not hit, because no reset test of the coverage selection catches the prefetcher busy (Bins not hit in `doc/verification.rst`).
- A listed seed can stop reproducing its case after an unrelated testbench edit, because local variables added to a task can change the stimulus.
- With atomics built, the bank's first beat is checked to depth 40 only (`bank_load_amo_short`, outside CI), because PDR left `hit_first_beat` open after 2 h 10 min.
- The bank's data-port, directory and snoop checks are bounded at depth 25, the MSHR chains at 22 and the AXI master checks at 11, because their unbounded proofs did not close in the time tried.
- The worst hit from the bank's request input (113 cycles) is proved only at two cores with ECC off, its nine-source figure of 603 cycles is checked only in simulation, and the wait for eligibility is not bounded.
- The loaded-hit budget of 96 cycles is not bounded formally, and its maintenance charge was derived before the maintenance take was registered.
- Timing is not met at the full geometry (bank -287 ps from the request valid to the MSHR table, from the MSHR join table to the arbiter and from the P4 way to the forwarding response's directory entry, I/O port -28 ps) on the paths listed under Synthesis in `doc/verification.rst`, because those paths have not been cut, and this release's I/O port has not been synthesized at the full size.
- The units have not been joined and timed as one design on a current tree, and `make place` has not been run.
- `make pnr` does not pass, because of its 53 entries only `cl2_snoop`, `cl2_bank_srsp` and `cl2_pipe_outcome` pass on the current tree, 21 more pass on earlier trees with their units unchanged, 2 fail, 11 stopped and 16 have not been run, and an entry of about 30,000 cells needs 8.5 to 11.6 GB and up to 3 hours to route on a shared machine (Layout in `doc/verification.rst`).
- `cl2_axi_master` and `cl2_bank_match` stopped for memory in detailed routing (the second while `.ci/run` shared the machine, and its second routing did not finish), and `cl2_mshr_fwd` and `cl2_mshr_ar` stopped in pin placement and have not been run with their new pin settings.
- The sub-unit port budgets of `syn/cl2.sdc` hold only while the neighbours keep the logic that the SDC names, because the bank has not been laid out or timed as one design, and `cl2_plru` meets WC setup by 9.8 ps and `cl2_snoop` by 0.2 ps only.
- The P4 stage signals that `syn/cl2.sdc` gives 15% to 20% of the cycle as inputs of `cl2_bank_srsp`, `cl2_bank_decide` and `cl2_bank_lbuf` leave registers of `cl2_pipe_lookup`, which has no matching output budgets, because the SDC places those registers in the parent that is not laid out and `cl2_pipe_lookup` has not been laid out.
- `cl2_bank_fix` and `cl2_bank_events` may add hold buffers up to half their instance count, because their outputs come straight from registers (ST-05).
- `make gatesim` refuses builds with more than one bank, because one AXI master netlist serves every port.
- The SRSP FIFOs of the core adapters (two rows of 256 bits per beat) stay in flops, because the smallest two-port macro takes more area. Each response queue of six rows per bank maps to six 32 x 46 register-file macros, most of whose rows are unused.
