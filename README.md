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
| loaded hit, eight cores and an I/O master keeping ARVALID high with reads to the same bank (16, 8 and 1 ARIDs), worst | at most 96 | 61 (cores), 65 (I/O reads from their first ARVALID cycle) | `top.loaded_hit_io`, `_eight`, `_one_id` |
| the same with the I/O master writing lines of the bank | at most 96 | 1185, listed below | `top.loaded_hit_io_write` |
| loaded hit of the cores while a full flush walks the banks | at most 96 | 162, listed below | `top.loaded_hit_flush` |
| loaded hit of the cores with the scrubber at an interval of 16 cycles, four sets per bank | at most 96 | 142, listed below | `top.spec_loaded_hit_scrub` |
| loaded hit without a snoop of the line while one core stores to and writes back shared lines every 20 cycles | at most 96 | 107 (182 for hits that meet a snoop), listed below | `top.spec_loaded_hit_shared` |
| data-array bandwidth on uniform random hits across four banks | at least 90% | 92.3%, none snooped | `top.throughput` |
| the same with every line evicted after its grant | at least 90% | 91.4% | `top.throughput_evict` |
| reads in flight per AXI port, streaming misses with dirty victims, 86-cycle memory | 43 (requirements' sizing), checked at 90% | 41.3 and 41.6 | `top.dr11_dirty_stream` |
| the same with clean victims | 43, checked at 90% | 41.3 and 41.4 | `top.dr11_clean_stream` |
| one-line I/O reads in flight at the I/O port, misses over four banks | 43, checked at 90% | 66.3 | `top.io_read_stream` |
| snooped hit, request valid to first data beat, owner answering at once | none | 35 (owner without data), 28 (with data) | `top.snooped_hit` |
| loaded hit at one bank, worst, and share of the data-array bandwidth | at most 96 | 59 and 100% (reads with Evicts), 59 and 100% (stores with WriteBacks) | `bank.loaded_hit` |
| hit latency at the bank, P0 to first beat | 8 | 7 predicted, 8 otherwise | `bank.hit_latency` |

The bandwidth, streaming and plain loaded-hit figures above were measured
before this tree's maintenance and merge-path gap changes. With those
changes and the withdrawn eligibility hold, `top.throughput`,
`top.throughput_evict`, `top.loaded_hit`, `top.loaded_hit_io` (all three)
and `bank.loaded_hit` gave the same figures, and `top.dr11_dirty_stream`
and `top.dr11_clean_stream` passed (42.5 and 43.0, 42.9 and 43.0), while
`top.io_read_stream` fell to 49.2. The final tree has not been measured
for them.

`make coverage` counts Verilator's line and branch points over `rtl/` for
every unit and bank test and the top-level tests on the small geometries.
Its last full run, on the tree before this release's changes (345 tests in
53 builds), measured 4295 of 4295 lines and 1616 of 1616 branches after the
26 excluded lines of `dv/tests/cases/coverage_exclusions.tsv`, each with
its reason, and hit every cover point of the test plan. Verilator places no
point on a continuous assignment without a conditional operator and counts
no toggles, so these figures say which blocks and arms ran, not which
conditions were seen both ways. `make coverage` also counts the bins of the
protocol covergroups of the test plan and fails on any bin that is neither
hit nor listed there with its reason (Functional coverage in
`doc/verification.rst`). On this release's tree it has not been run to the
end. Over 135 runs of 128 of the 176 bank and top-level tests, made before
this release's other changes were merged, 682 of 705 bins were hit. Coverage
runs of the top-level `spec_*` tests that direct the other 23, with
`top.spec_reset_busy` and `top.io_cases_fill_errors`, hit all of them, so
none is listed now.
`make formal` proves exclusive directory ownership by k-induction (depth 3)
and the bank hit latency by PDR at one bank, two cores and four MSHRs, and
runs the other bank and AXI master checks bounded (depth 25, 22 and 11) with
cover checks that show a hit, a wake and a fence answer inside those depths.
The wait for a request slot at one bank with two cores is checked on the
bank arbiter and the crossbar's request arbiter, bounded at depth 200, with
a cover check that reaches the longest closed run inside that depth.
`doc/verification.rst` has the details.

`make synth` (slow corner, before placement) counts the full design as
follows. It ran on a tree of the previous release, before its last
writeback-slot, victim, arbiter and P3 victim-choice changes. Its timing is
under Known issues.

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

On this release's tree the CI targets ran on fresh clones in parallel
rather than as one `.ci/run`: lint and elab passed, `make formal` passed
all 10 CI checks in 19 min 36 s, and `make test` gave 393 passed and the 3
known failures listed below (249 unit and bank tests, 147 top-level
tests). The 10 mutant rows in files
that changed since the table's last full run (the bank and the crossbar)
were run again and killed, and `make coverage` was not run to the end.

`make model` (outside CI) explores the whole state space of every run: the
message model at two cores and two lines (206,833 states), at three cores and
two lines with two requesters active (2,292,167 states, 199 s), and at two
cores with the I/O port and maintenance (3,037,497 states, 245 s), and the
pipeline model. What the cuts leave out is in `doc/protocol_model.rst`.

The mutant table holds 33 rows that CI runs. Rows M02, M04, M06, M08, M12,
M19, M23, M25, M27 and M30 left it because their lines are gone. M38 (the reset value of the prefetcher's table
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
  Holding a source out of new requests while one of its MSHRs wants to
  read brought the worst hit to 339 cycles, but with that change
  `top.mnt_random_b4` (seed 116) found a directory entry naming a core
  whose L1 had the line invalid, so it is not in this tree.
- `top.loaded_hit_flush` (full, seed 154) fails. Before maintenance was
  limited to its slot on a busy bank a core hit took up to 269 cycles
  against 96 (182.3 on average). With the slot rule and the withdrawn
  eligibility hold the flush of the loaded bank took 262,146 cycles, one
  operation in 32, and the worst hit was 162 cycles (121 without a snoop
  of the line, 65.1 on average). The worst hits meet snoops, which the
  loaded-hit budget does not count. The final tree has not run this test
  to its end.
- `top.spec_loaded_hit_scrub` (b4s4, seed 162, `SCRUB_INTERVAL` 16)
  fails: a core hit takes up to 142 cycles against 96 (71.0 on average).
  In a trace of the worst case with the withdrawn eligibility hold (117
  cycles), the hit reached P0 while a scrub of its own line held the set
  interlock, parked, and replayed after the scrub's install, 28 cycles
  later. The loaded-hit budget does not count a scrub of the hit's line.
  Intervals other than 16 have not been measured on this tree.
- `top.spec_loaded_hit_shared` (b4s4, seed 166) fails: while one core
  stores to and writes back shared lines every 20 cycles, a hit without a
  snoop of its line takes up to 107 cycles against 96. This case has not
  been traced.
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
- A miss that takes a victim entry's data with an uncorrectable word logs
  the error, but the line is installed with the word as read and fresh
  check bits and answered OKAY, because the array write cannot keep a word
  uncorrectable. This can hand corrupted data to a core.
- One-line I/O writes that all use one AWID reach 0.083 lines per cycle,
  because each waits for the completion of the one before (0.492 with
  eight AWIDs). The 16 write-slot lines (8,192 bits) are in flops with a
  write enable per byte, because the head presents its line in the cycle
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
  The wait before P0 is checked at one bank with two cores on the bank
  arbiter and the crossbar's request arbiter (`bank_arb_short`, bounded at
  depth 200, not proved): a request slot opens within 33 cycles while a
  source is eligible, and a head that stays eligible sees at most two
  grants to the other core, so it reaches P0 within 99 cycles and its
  first beat within 107. A PDR run of that harness was stopped with two of
  five properties proved. The time a core waits to become eligible (for a
  free MSHR, tracker entry or response slot) is not bounded.
  `bank_wait_prove`, the whole bank from the head to the first beat with
  the maintenance port free, was undecided after 60 minutes (two of four
  properties proved) and is not in CI. The loaded-hit budget of 96 cycles
  is not bounded formally. `doc/verification.rst` lists what is assumed.
- Timing is not met. The full design was last timed by `make synth` on an
  older tree (-177 ps, TNS -37.7 ns, paths from the MSHR table). This tree
  holds the bank change for those paths: the MSHR table written into its
  free entry every cycle, pins and the MSHR line match registered a cycle
  ahead, and `bank_req_open` and `bank_mnt_take` registered. With it the
  full-size bank alone (`make synth UNITS=cl2_bank`, 4 banks, 512 sets,
  every port given 40% of the cycle by `syn/cl2.sdc`, slow corner, before
  placement, ideal clock, rtl/ tree `867438a`) had 764,432 cells, 105,268
  flops and 636 macros and a worst setup slack of -513 ps (TNS -20.0 ns).
  The worst paths started at the input `xbar_req_src` and ended in the
  arbiter's slot counters (-513 ps, 33 levels), `rsp_busy` (-389 ps) and
  the MSHR forward logic (-319 ps), and internal paths from the P4 hit way
  reached `rsp_busy`, the data command and `read_c0` (-136 to -93 ps).
  Since then the crossbar grant only selects between slot counts and
  compares made with and without the request at P0, and the hit way's
  directory entry is registered at P3. On rtl/ tree `aa84d2c`, where the
  forward slot check also left the grant out by keeping a slot for every
  source that might be at P0, the same run gives 783,444 cells, 107,424
  flops and 636 macros and a worst setup slack of -105 ps (TNS -3.0 ns).
  The worst paths run from the MSHR join state through the per-entry
  sources to the arbiter's slot counters and `bank_src_ok` (-105 ps, 35
  levels), from the victim valid bits to `rsp_busy` (-103 ps), the early
  read at P3 and `valid_c0` (-59 and -56 ps), from `xbar_snp_ready` to the
  snoop pick (-59 ps) and from `xbar_req_valid` to the tag RAM address
  (-40 ps). That forward check cut the read bandwidth of `bank.loaded_hit`
  to 87%, so this tree answers it three ways (no request at P0, one of the
  entry's destination, one of another source) and lets the grant select
  the answer last. This tree has not been timed.
  The register block's registered APB decode, the grown I/O port and the
  response-slot changes have not been synthesized, and `make place` was not
  run. `axm_r_valid`, `axm_r_err` and `axm_r_mshr` reach `bank_rspd_valid`
  in the same cycle (the second beat of a forwarded fill), which keeps the
  first R beat 3 cycles from the core.
- `top.flush_idle` checks that an idle flush writes at most one line per
  dirty or exclusive line, but an E copy may answer the SnpShared of a
  second reader with its clean data, which leaves the line dirty in the L2
  and is written by the flush as well. The bound therefore holds only for
  some stimulus. On rtl/ tree `62cd6f9` (the timing change with the Evict
  fix) seed 108 gave 42 writes for 26 dirty and 13 exclusive lines, every
  line written once, 6 of them lines dirtied that way, and rtl/ tree
  `daa020c` gives the same 42 writes, so the test fails. Before the bank
  timing change seeds 108 to 111 gave 36, 36, 38 and 37 writes.
- `bank.mnt_traffic_lean` (seed 4) fails with 99 maintenance operations
  during its traffic against the 100 it requires. The count depends on the
  seed. Before the bank timing change seeds 4 to 10 gave 106, 115, 104,
  100, 106, 111 and 90, and on rtl/ tree `daa020c` they give 99, 112, 97,
  110, 103, 100 and 102.
- `make pnr` runs the stock flow unit by unit from `syn/config.mk` and
  `syn/cl2.sdc` and no unit has passed. `cl2_regs` (BANKS 2, SETS 128, rtl/
  tree `525248b`, 30% utilization, density 0.50, one site of cell padding)
  passed global routing with setup and hold met (+10 ps worst setup) and
  left 8,554 violations after the first detailed-routing iteration. It was
  stopped at 30% of the second iteration (6,576 violations) after about two
  hours of detailed routing, so it has no result. The other units were not
  run.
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
  for every port. It ran on rtl/ tree `525248b`, before this release's
  bank, I/O port and register changes. The Verilator testbench reaches into internal signals
  and cannot run on a netlist.
- The response queues (6 x 256 bits) and SRSP FIFOs (2 x 256 bits) of the
  core adapters stay in flops under `cl2_ram_1r1w`, because the smallest
  two-port macro takes more area for them. Merging each adapter's four
  response queues into one 24 x 256 array would map to macros.
