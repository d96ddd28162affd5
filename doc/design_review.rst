Chalcocite-L2 design review
===========================

The plan was reviewed twice before design work, each time by reviewers who had
no part in it, who worked concrete cases through it and recomputed its
budgets. Every fault they showed is listed below with the fix that went into
the plan. DR rows come from the first review and PR rows from the second. SR
rows are faults that changed the architecture later, found while the
specification was written, by a top-level test and against the protocol
model's rules. MC rows are
counterexamples of the protocol models, each replayed by a directed test. TR
rows are faults found by the tests of the feature units after they joined
the banks. RV rows come from a review of the later changes for timing, the
response and WbAck slots and the I/O read hold, by reviewers who had no
part in them, FV rows from the formal checks, and ST rows from the timing
runs of ``make synth`` and ``make pnr``. LH rows are faults traced in the
loaded-hit tests, and their results come from runs of the named tests alone,
not from ``make test``. RV-04 and RV-06 concern
the bank timing change, which is in this release with the fix of TR-10.
Tests are named as ``bench.test`` (``dv/bank``, ``dv/top`` and ``dv/unit``)
and run under ``make test``. The results are those of the last ``make test``
run.

.. list-table::
   :header-rows: 1
   :widths: 7 33 12 28 20

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - DR-01
     - Core 0 misses on a ReadShared and its first R beat is forwarded as
       DataUnique. Core 1's ReadShared then merges and gets DataShared at
       install while core 0 writes the line in M.
     - coherence violation
     - Merging only before the first grant. A fill with several requesters
       grants DataShared to all. Later requests chain and replay.
     - ``bank.merge_readers``, ``bank.merge_after_grant``,
       ``bank.merge_fill_err``, ``bank.dr01_merge_window``,
       ``top.dr01_merge_after_grant``: pass.
   * - DR-02
     - The first R beat is forwarded before the MSHR holds a way, or the
       second beat comes late or with SLVERR after the first went out as
       OKAY.
     - data corruption, inclusion broken
     - Victim chosen in the first pass. Forwarding only with the way held and
       both beats OKAY on consecutive cycles, otherwise from the line buffer
       at install.
     - ``bank.dr02_fill_gaps``, ``bank.pinned_set``,
       ``top.dr02_beat_errors``: pass.
   * - DR-03
     - A WriteBack that names an L2 way crosses the back-invalidation of its
       line. The way already holds the new line, so the WriteBack is dropped
       and the stores are lost.
     - data corruption
     - No way index on WriteBack and Evict. They are matched by address
       against MSHRs and victim entries first, then the tags.
     - ``bank.dr03_wb_backinv``, ``bank.dr03_wb_into_mshr``,
       ``top.dr03_wb_cross_backinv``: pass.
   * - DR-04
     - A clean line with two sharers is evicted with no data in its victim
       entry. A sharer's CleanUnique misses on it and waits for data from the
       entry that never comes.
     - hang or data corruption
     - After the back-invalidation the miss takes the entry's data if it has
       any, otherwise it reads memory.
     - ``bank.dr04_clean_evict``, ``bank.dr04_victim_take``,
       ``top.dr04_clean_shared_eviction``: pass.
   * - DR-05
     - Eight cores store into one bank with L1s full of dirty lines of that
       bank. WriteBacks take read windows ahead of requests and the oldest
       request waits 152 cycles.
     - target miss (loaded hit)
     - Writes use the cycles between read windows. Requests and completions
       share read windows, and queued requests per source are bounded.
     - ``bank.loaded_hit`` (one bank, read hits with Evicts and store hits
       with WriteBacks): worst 62 cycles (reads) and 63 (stores), pass.
       ``top.loaded_hit`` (eight cores, read hits with Evicts on bank 0):
       worst 55 cycles, pass. ``top.loaded_hit_io``, ``_eight`` and
       ``_one_id`` (eight cores and an I/O master keeping ARVALID high over
       16, 8 and 1 ARIDs, each I/O read timed from its first ARVALID
       cycle): worst 64 cycles for cores and 68 for I/O reads, pass.
   * - DR-06
     - A word with a double-bit error is merged by an AMO, a partial I/O
       write or the scrubber and written back with fresh check bits, so later
       reads return bad data as OKAY.
     - data corruption
     - An uncorrectable word is never re-encoded. The line is left
       unchanged, the operation returns an error and the event is logged.
     - ``bank.amo_err`` (AMO on an uncorrectable line answers ECC_ERR and
       writes nothing), ``bank.scrub`` (an uncorrectable line is logged at
       every pass and never rewritten), ``unit_rmw``, ``unit_data_array``,
       ``top.ecc_amo``, ``top.ecc_scrub``, ``top.ecc_scrub_b1``,
       ``top.io_cases_ecc`` (partial writes over an uncorrectable word get
       SLVERR and leave the line), ``bank.victim_take_ecc``,
       ``top.ecc_victim_take`` (an uncorrectable word in a taken victim
       entry is installed with poisoned check bits, answered ECC_ERR and
       written to memory as read on eviction), ``top.ecc_victim_ram_mnt``:
       pass.
   * - DR-07
     - A set-and-way clean or a flush started just after reset reads tags
       that are not yet initialized and writes random data to memory.
     - data corruption in memory
     - Maintenance, flush and scrub report busy until every bank has finished
       tag initialization.
     - ``top.reset_mid_traffic``, ``top.apb_first_cycle``: pass for the
       request and register parts. ``bank.mnt_init``: an operation offered
       from reset release is taken after ``bank_init_done``, pass.
       ``top.mnt_reset`` (commands refused until ``STATUS.INIT_DONE`` and no
       memory write from reset through the first flush) and ``top.mnt_busy``
       (a second command or a flush during an operation gets PSLVERR and has
       no effect): pass.
   * - DR-08
     - A partition mask passes through zero while a miss waits for a way.
       Nothing in the set installs or retires, so the miss and its chain
       hang.
     - hang
     - A zero mask means all ways, and a mask write wakes every miss waiting
       for a way.
     - ``bank.dr08_mask_zero``, ``top.dr08_mask_through_zero``: pass.
   * - DR-09
     - The way predictor is wrong on most random hits, and a relaunched read
       collides with the next operation's data window.
     - target miss or structural hazard
     - Every data read is launched from the registered hit way at P4. The
       predicted read uses only an idle array cycle.
     - ``top.targets``: every unloaded hit within 12 cycles, predicted hits
       at 11, pass. ``bank.hit_latency``: 7 and 8 cycles from P0.
   * - DR-10
     - An L2-dirty bit in the tag row forces a tag write on every writeback,
       and line buffers written one beat at a time have no write mask.
     - target miss, not buildable
     - The dirty bit lives in the directory entry. SRAM timing is one access
       per cycle with a read register a cycle later. Line buffers hold one
       row per beat.
     - ``bank.loaded_hit`` bandwidth figure (one bank): pass.
       ``top.throughput`` (four banks, the L1s keep the lines): 92.2%, pass.
       ``top.throughput_evict`` (an Evict after every grant): 92.3%, pass.
       ``make synth`` built bank 0 with the RAM wrappers mapped
       to macros (248,531 cells, 117 macros). The rest of the design did not
       finish synthesis in the last run (README).
   * - DR-11
     - Victim entries held until the write response carry 0.09 lines per
       cycle per bank against the 0.25 that a dirty streaming miss needs.
     - target miss (memory parallelism)
     - The victim entry frees at its last W beat. The AXI master's write
       table holds the line until B and stalls any AR or AW for it.
     - ``unit_axi_master.hazard``: pass (held AR and AW).
       ``top.dr11_refetch_before_b`` (B held 400 cycles, the AR of the
       re-fetch comes 3 cycles after B in every bank, written data returned):
       pass. ``top.dr11_dirty_stream`` (86-cycle memory, one dirty victim per
       fill): 41.6 and 41.3 reads in flight per port against 38.7 (90% of
       43), pass, with 32 tracker entries, WbAck slots apart from the
       response slots and three response slots per core, which let almost
       every fill be forwarded. ``top.dr11_clean_stream`` (clean
       victims): 41.3 and 41.4, pass. ``top.io_read_stream`` (one-line I/O
       reads that miss, over the four banks): 66.3 in flight at the I/O
       port, pass.
   * - DR-12
     - The cycle-2 arbiter and the fill route each need about 2 ns against
       the 1739 ps clock.
     - timing failure
     - Eligibility from registered state, registered one-hot grant, payload
       mux in P0, requester copied into the AXI ID table.
     - Bank 0 alone timed after ``make synth``, before placement: -352 ps
       from the ``axm_r_mshr`` input to the arbiter's ``bank_src_ok``, and
       -487 ps worst overall, listed in the README.
   * - DR-13
     - Two banks of one AXI port miss in the same cycle, and with one AR
       register the second AR issues late.
     - target miss (minor)
     - The AR is driven from both banks' registered requests through a 2:1
       mux.
     - ``unit_axi_master.dr13``: pass. ``top.dr13_two_bank_misses``: the
       first AR 8 cycles after the requests and the second one cycle later,
       9 cycles after its request, since the AR leaves a port register. The
       second AR is listed as a known issue.
   * - DR-14
     - A hit that needs a snoop wastes its read window and needs a second
       one, which pushes throughput toward the 90% floor.
     - target risk
     - The P4 read goes into the MSHR line buffer and the completion sends
       from there. The throughput test prints the snooped fraction.
     - Built. A snooping hit reads its line into line buffer B at P4, and the
       owner's data goes to the requester from the writeback slot or the line
       buffer. ``bank.snooped_hit`` and ``top.snooped_hit`` print the latency
       from request to first beat (no target). ``top.throughput`` prints the
       snooped fraction, 0% in its stream.
   * - PR-01
     - A request hits a way that an older miss, one or two cycles ahead in the
       pipeline, has just chosen as its victim. The request is granted while
       the back-invalidation goes out, and the line ends with two owners.
     - coherence violation
     - P4 compares set and hit way with every victim chosen and not retired,
       including those of the two operations ahead. A match is a miss behind
       that eviction.
     - ``bank.victim_hit``, ``bank.reserved_way_hit``, ``make model``
       (pipeline model, rule 14): pass.
   * - PR-02
     - One side leaves reset and hands out credits while the other is still
       in reset. The credits are lost and the channel never starts.
     - hang
     - Link-ready levels on every core port. Credits flow only while both are
       high.
     - ``top.link_levels``: pass.
   * - PR-03
     - A miss waits for a way in a fully pinned set. The pin is released by
       a fill error or an upgrade, not an install, and the miss is never
       woken.
     - hang
     - Every release of a pin in the set wakes every waiting miss, as does a
       partition mask write.
     - ``bank.pin_release_err``: pass.
   * - PR-04
     - A steady flow of snoop responses and evicts takes every non-read
       cycle, and MSHR installs never issue.
     - hang (starvation)
     - MSHR work gets at least one of every four non-read cycles while it
       waits. SRSP messages still drain within a bound.
     - ``bank.srsp_load``: pass.
   * - PR-05
     - R beats and data-array reads or snoop data write the same line buffer
       in one cycle through its single write port.
     - data corruption
     - Two line-buffer arrays per bank, one written only by R beats. A bit
       per MSHR names the array that holds its line.
     - Covered by construction (two arrays) and by every bank random test
       with fills and WriteBacks. No dedicated test.
   * - PR-06
     - Two REQ credits per core leave too little slack in the credit loop to
       reach 90% throughput. A third credit alone raises the loaded-hit bound
       to 25 x 4 + 12 = 112 cycles, past 96.
     - target miss
     - Three REQ credits, and requests get three of every four read windows
       when completions wait, which gives 25 x 8/3 + 12 = 79 cycles plus
       maintenance slots.
     - ``bank.loaded_hit``: pass at one bank. ``top.throughput``: 92.2%,
       pass.
   * - SR-01
     - While the specification was written: two cores each hold both of
       their response slots with requests waiting for the other core's
       snoop response, and each snoop response waits behind a WriteBack whose
       WbAck needs a slot.
     - deadlock
     - A request that misses or needs a snoop gives its slot back at P4 and
       takes one again when it completes. A WriteBack or Evict reserves its
       WbAck slot when it issues.
     - Every bank and top random test with snoops and WriteBacks: pass.
   * - SR-02
     - Found by ``top.random_lean``: a WbAck held for the core's snoop
       response keeps its response slot. The core's next Evict to that bank
       then cannot get a slot and stays in the writeback slot, and the snoop
       response that would release the WbAck waits behind it.
     - deadlock
     - A held WbAck gives its slot back at P4. While a WbAck of a core is
       held, every SRSP message of that core reserves a slot when it is
       picked.
     - ``top.random_lean`` (seed 21): pass after the fix.
   * - SR-03
     - Core 0 holds a line in E and core 1 sends ReadShared. The owner
       answers the SnpShared with SnpRespI, and the MSHR, which decided
       shared at P4, decides again from the directory when it sends. No
       holder is left, so core 1 is granted DataUnique, where rule 4 of the
       protocol model keeps the grant type of the first P4.
     - the RTL runs another protocol than the model
     - A snooped ReadShared keeps the grant type of its first P4, both when
       it sends from line buffer B and when the owner's data is forwarded.
     - ``bank.snooped_rs_gone``, ``bank.snooped_rs_gone_b4``,
       ``top.snoop_shared_resp_i``
   * - SR-04
     - A core sends SnpRespI with the tag of a snoop that is on its way to it
       but has not reached its port, and answers the snoop itself later with
       SnpRespIData. The bank matched at P2 from the snoop engine's send, so
       the early response closed the snoop, the real answer was dropped, the
       dirty data was lost and the line had two owners. A response sent in
       its snoop's own cycle with another line's address was applied to that
       other line.
     - data loss, two owners
     - The core port keeps the tag and line of each bank's snoop outstanding
       at the port, drops a response that answers none, and passes an answer
       on with its snoop's line.
     - ``top.early_snp_resp_*`` (17 rows), ``top.early_srsp_*`` (7 rows,
       random traffic with stray responses), ``unit_port.b1_early``,
       ``b2_early``, ``b4_early``: fail before the change, pass after.
   * - SR-05
     - Found against rule 6 of the protocol model and the L2 guarantees of
       the interface. Core 5 owes a bank the answer to a SnpInvalidate of
       line A, so the snoop of core 5 that core 6's ReadUnique of line B
       needs waits in the snoop engine. Core 5 writes B back, or evicts it
       from E, before that snoop is sent. The WriteBack or Evict cleared
       core 5's pending bit, and the decided snoop was never sent. A victim
       entry's back-invalidation and a SnpShared for a ReadShared lost
       their snoop in the same way.
     - the RTL runs another protocol than the model
     - A WriteBack or Evict leaves the snoop table alone. It is still the
       core's data or clean reply. A WriteBack writes the array and line
       buffer B, or the victim entry, and either message takes the core out
       of the directory. The snoop is sent once the core is free, the
       core's SnpRespI only closes it, and the entry ends at that answer. A
       WbAck is held only for a snoop already sent.
     - ``top.overtaken_snp_*`` (15 rows: MSHR snoops with WriteBack,
       Evict and SnpShared, victim entries with WriteBack and Evict, in 1, 2
       and 4 banks), ``bank.overtaken_snp_*`` (8 tests, with a re-request
       after the WbAck), ``top.overtaken_random_*`` (3 random rows with
       slowly answering cores, each failing without a snoop after a WbAck):
       fail before the change, pass after. ``a_pending_sent`` and
       ``a_entry_answered`` in ``cl2_snoop_chk`` and the snoop table
       properties of ``bank_short`` fail before and pass after. Mutant M47
       puts the cancel back.
   * - MC-01
     - Counterexample 1 of the protocol model: two sharers of A, core 0 sends
       CleanUnique while core 1 evicts, and the bank lists core 0 as owner
       while its UpgradeAck is in flight and its L1 is still in S.
     - none (a fault of the model's inclusion check)
     - The inclusion check accepts an owner in S whose UpgradeAck is in
       flight (protocol rule 13).
     - ``top.model_cex_1`` (core 1's Evict swept over 16 cycles in both fill
       orders, arrays compared with the L1s after every upgrade): pass.
   * - MC-02
     - Counterexample 2 of the pipeline model without row forwarding: a
       ReadShared one read window behind the snoop completion that makes
       core 2 the owner decides on the old row and snoops core 1.
     - coherence violation
     - None needed. Directory row forwarding is part of the architecture.
     - ``top.model_cex_2`` (core 0's request swept from 19 cycles before to
       13 cycles after core 2's first beat): pass.
   * - MC-03
     - Counterexample 4 of the protocol model: a clean by address finishes
       while its line sits in a dirty victim entry whose write has not
       reached memory, so memory is stale after the clean has ended.
     - data corruption in memory
     - Rule 15 of the protocol model. A clean waits until the victim entry
       of its line has written memory.
     - ``top.mnt_cex_4`` (the clean stays busy while the victim's write is
       held and ends after its last W beat, memory holds the latest data):
       pass.
   * - TR-01
     - Found by ``top.ecc_random_b4``: an install is picked while a
       WriteBack merges into its MSHR at P4. The arbiter judged the install's
       line buffer from the MSHR state before the merge, so a send from line
       buffer B lost its second-half read and carried another line's half
       with OKAY. No ECC error is needed.
     - data corruption
     - The merge counts as a line buffer B reader in the arbiter. The bank
       checker asserts that the pipeline and the response unit never read one
       line buffer in the same cycle.
     - ``bank.merge_install_1``, ``bank.merge_install_2``,
       ``top.ecc_random_b4``, ``top.pf_random_b4_s303``: pass.
   * - TR-02
     - Found by ``top.ecc_double``: a core answered ECC_ERR stays recorded as
       a holder, because the directory is written at P4 before the ECC result
       is known, and is snooped later.
     - coherence violation (stale holder)
     - The line goes into a repair queue and a repair pass removes the core
       from the directory entry. Until then requests that would snoop the
       core or evict the line replay.
     - ``bank.ecc_uncorr_hit``, ``bank.ecc_uncorr_race``, ``top.ecc_double``:
       pass.
   * - TR-03
     - Found by ``top.amo_serial``: AMOs and a ReadShared to one line arrive
       one cycle apart, and one core is granted after three younger requests
       because the arbiter kept its served bits across idle cycles.
     - ordering violation
     - A rotation ends in any cycle with no unserved source waiting, granted
       or not.
     - ``top.amo_serial``, ``unit_req_arb``, ``unit_xbar``: pass.
   * - TR-04
     - Found by ``top.io_cases_fill_errors`` and
       ``top.io_cases_ecc_full_write``: an I/O read whose fill got DECERR was
       answered SLVERR, and a full-line I/O write over a line with an
       uncorrectable word was answered OKAY.
     - wrong response
     - The AXI master marks DECERR beats and the MSHR keeps the mark. A
       full-line write over an uncorrectable word is refused like a merge.
     - ``top.io_cases_fill_errors``, ``top.io_cases_ecc_full_write``,
       ``bank.io_decerr``: pass.
   * - TR-05
     - Found by ``top.mnt_corner_by_way``: a clean by set and way ends while
       a victim of its set, allocated before the operation was taken, still
       waits to write memory.
     - memory not current when an operation ends
     - Each bank has a write fence in its AXI master. The sequencer opens it
       at the command with the line, the set or every write of the bank as
       scope and closes it when the bank has finished. The master records
       the matching write-table entries and answers once each has had its
       B, with an error flag, so an operation or flush ends at the B and
       reports BUS_ERR or ``FLUSH_ERR`` for a failed write. Victim entries
       still retire at their last W beat. Protocol model rule 21.
     - ``top.mnt_corner_by_way``, ``top.mnt_cex_4``, ``top.mnt_long_b``,
       ``top.mnt_end_random``, ``top.mnt_write_error``,
       ``top.mnt_way_miss``, ``top.flush_random_b4``,
       ``top.flush_io_writes``, ``top.flush_write_error``,
       ``unit_axi_master.fence``, ``top.mnt_set_victim`` (the set's victim
       entries matter only while a victim waits for its back-invalidation,
       because a write already in the AXI master is held by the fence):
       pass.
   * - TR-06
     - Found by ``top.perf_counts``: the cache-to-cache forward event (bank
       event 5) is never counted.
     - wrong performance count
     - Snoop data sent straight to the requester counts, and so does the
       line-buffer grant of a request whose snoop brought data.
     - ``top.perf_counts``: pass.
   * - TR-07
     - Two fill errors in two banks in one cycle.
     - lost error event
     - None needed. The error log takes the lower bank and counts the other
       in ``ERR_OVERFLOW``.
     - ``top.errlog_two_banks``: pass.
   * - TR-08
     - Found by ``top.throughput_evict``: with every line evicted after its
       grant, a core's Evict waits for the one writeback slot it has at the
       bank while its previous message waits for a non-read cycle, and the
       bank reaches 65.7% of the data-array bandwidth.
     - throughput below target
     - Two writeback slots per core, used in turn, the crossbar's SRSP hold
       cut to two cycles, three victim entries overlapped in the writeback
       engine, and idle read windows given to SRSP messages and installs.
       The figure is 79.4%, still below the target, and listed as a known
       issue.
     - ``top.throughput_evict``: fails, known failure. ``top.throughput``,
       ``bank.loaded_hit``: pass.
   * - TR-09
     - Found by synthesis of the I/O port: indexed part-selects over the
       write-slot and read-slot flops became 33-bit signed shifters (one of
       8,192 bits), and the unit ran out of memory in technology mapping.
     - design cannot be synthesized
     - Every indexed store is a per-entry decoded write and every indexed
       read a one-hot AND-OR select. The unit synthesizes in 286 MB.
     - ``make synth`` finishes (its timing fails, see the README),
       ``make gatesim``, ``unit_io_port`` and the top-level I/O tests pass.
   * - RV-01
     - The I/O read figure of the loaded-hit budget counts 12 cycles from the
       grant to the first R beat, where the port's own path gives 13 or 14.
       With 14 a read takes 85 cycles before maintenance slots, and the
       seven slots that fit in that time bring it to 99.
     - target miss (loaded hit, I/O read)
     - None in this release. The budget row in ``doc/architecture.rst``
       keeps the I/O sum of 95, and the measured worst case is well below
       it.
     - ``top.loaded_hit_io``, ``top.loaded_hit_io_eight``,
       ``top.loaded_hit_io_one_id``: I/O reads at most 68 cycles, pass.
   * - RV-02
     - An I/O write or merge to the loaded bank goes through the merge path,
       so no read may issue two or three cycles after it. Every rotation
       then loses a read window, and a core hit can take 99 cycles in the
       budget's own model. The loaded-hit test used reads only.
     - target miss (loaded hit)
     - Partly fixed. Snooping-hit captures are written five cycles after
       P4, so only core AMOs keep the two-window gap. The test then showed
       a second cause: an I/O write parked for snoops waits to replay while
       the stream of I/O writes keeps the port's response slots promised,
       and the core requests chained on its line wait with it. In the
       worst case the hit waits for an I/O write of its own line whose AW
       came 275 cycles before the request and whose B came 813 cycles after
       it, and the readers of the line are then served one at a time. Not
       fixed, listed as a known issue. Holding a source out of new requests
       while one of its MSHRs wants to read gave 339 cycles in a trial. It
       is not in this release, because the whole test set has not been run
       with it.
     - ``top.loaded_hit_io_write``: 1185 cycles, known failure.
   * - RV-03
     - A waiting maintenance operation may take every second read window
       that no MSHR work or SRSP message wants, even while requests wait,
       so a flush or a short scrub interval makes a request grant cost 4
       cycles instead of 8/3, and a core hit takes about 117 cycles.
     - target miss (loaded hit under a flush)
     - An idle window goes to maintenance only after a window opened to
       requests went unused, and the maintenance period is 32 cycles. The
       worst hits left meet snoops or a scrub of their own line, which the
       budget does not count. Listed as a known issue.
     - ``top.loaded_hit_flush``: 151 cycles, ``top.spec_loaded_hit_scrub``:
       163 cycles, known failures.
   * - RV-04
     - The line match moved to P2 does not see an MSHR freed at P4 in the
       P2 cycle (an AMO answered UNSUPP two cycles ahead of a ReadShared of
       its line). The ReadShared could become the active miss with no AR.
     - hang
     - An entry retired or relinked at P4 in the P2 cycle is compared with
       its new state, and a by-way operation is compared at P3.
     - ``top.rv04_amo_unsupp_race`` (112 cases, spacings 0 to 6 at the
       core ports): pass.
   * - RV-05
     - 24 completion-tracker entries, held from P0 to the CompAck, allow at
       most 41 core misses per port at memory, under the 43 of the
       requirements' sizing.
     - target miss (memory parallelism)
     - 32 tracker entries. The memory-parallelism budget counts the tracker
       and its CompAck tail as well as the MSHRs.
     - ``top.dr11_dirty_stream`` and ``top.dr11_clean_stream``: pass, at
       least 41.3 reads in flight per port.
   * - RV-06
     - The registered P4 pins assume that only the operation at P4 changes
       a pin. A fill error that released its way at the R beat while a miss
       of a one-way partition mask was at P3 would leave that miss waiting
       with no wake-up to come.
     - hang
     - A pin released in the P2 and P3 cycles still counts for the victim
       choice, and the exact pins at P4 send such a request back to replay
       rather than to wait.
     - ``top.rv06_mask_fill_error`` (124 cases, the second miss swept from
       20 cycles before to 10 after the failing R beat): pass.
   * - FV-01
     - Found by the hit-wait check at the bank's request arbiter: a
       maintenance operation is taken in an idle read window, the next read
       window goes to MSHR work, and a second maintenance operation is
       taken in the next idle window, so the crossbar gets no window
       between them. Each operation also closes about five cycles (its
       take, P0, two merge-path cycles and the tag write slot), where the
       budget charges two. Request slots stay closed for up to 44 cycles
       while a core is eligible.
     - target miss (loaded hit under maintenance)
     - An idle window goes to maintenance only after a window opened to
       requests went unused, and maintenance operations no longer close
       the merge-path gap. With the take registered, request slots stay
       closed for at most 34 cycles.
     - ``bank_arb_gap``: proved, at most 34 closed cycles.
       ``bank_arb_reach``: a closed run of 33 cycles.
   * - TR-10
     - A clean keeps its line and sharers in the tags while its victim entry
       writes the data. An Evict from such a sharer hit the victim entry and
       left the core in the directory, so a later snoop or grant counted a
       copy that the L1 no longer held.
     - coherence (stale directory entry)
     - An Evict that meets a victim entry while its core still holds the
       line in the tags updates the directory.
     - ``top.mnt_random_b1`` (found it once the maintenance take was
       registered), ``top.mnt_random_b4``: pass.
   * - TR-11
     - A clean that hands its line to a victim entry leaves the line in the
       tags, so an AMO or I/O write that arrives before the W beats leave
       changes the L2 copy, and memory gets the data as of the command.
     - none (allowed by the Maintenance section of the interface document)
     - The reference model accepts exactly that data for the first write
       under a clean.
     - ``top.spec_mnt_meet``: pass.
   * - ST-01
     - The error log added its four per-kind event counts and then took one
       off for the logged event, all behind the 40% input budget of
       ``bank_err_type`` (-79 ps at the full geometry, 21 levels).
     - timing miss
     - The event total is counted from the inputs beside the kinds, and
       both overflow sums are formed before the log's take picks one.
       Register timing seen by software is unchanged.
     - ``make synth`` of ``cl2_regs``: +196 ps at 4 banks and 512 sets,
       +261 ps at 2 banks and 128 sets. ``unit_regs`` with
       ``a_overflow_adds_unlogged``: pass.
   * - ST-02
     - The writeback slots' offer hold used ``xbar_req_valid``, which put
       the crossbar's request in front of ``bank_req_open`` (an input to
       output path) and of the slot counters and ``bank_src_ok`` (-390 ps
       at 4 banks and 32 sets, 28 levels).
     - timing miss
     - The hold is decided without the request input, because the crossbar
       never grants in the cycle after a request. The MSHR requester is
       kept decoded in flops, and the snoop pick is worked out per core.
     - ``make synth`` of ``cl2_bank`` at 32 sets: -130 ps, the rest listed
       in the README. ``bank`` bench, ``bank_arb_gap``, ``req_wait_prove``
       and ``bank_hit_prove``: pass.
   * - ST-03
     - The I/O port's read sequencer looked up the slot tables to find the
       head line of the burst it picked (-607 ps, 37 levels), and
       ``xbar_req_grant`` reached ``io_axi_arready`` in the same cycle
       (-71 ps).
     - timing miss
     - Each read burst keeps its own head state, ARREADY's hold is decided
       before the cycle's grants, and the age pick leaves out the head
       slot whether or not it is granted. A grant reopens ARREADY one cycle
       later, so a new line is offered in its allocation cycle to keep the
       line rate.
     - ``make synth`` of ``cl2_io_port``: -28 ps, listed in the README.
       ``unit_io_port`` (``b1_line_stream`` at 0.500 lines per cycle) and
       the top-level I/O tests: pass.
   * - ST-04
     - Bank sub-units that decide outputs from inputs in the same cycle
       failed WC setup in layout, because every port had 40% of the cycle
       outside as for a registered boundary: ``cl2_bank_dcmd`` -131 ps,
       ``cl2_bank_pfuse`` -133 ps, ``cl2_plru`` -41 ps,
       ``cl2_bank_decide`` -20 ps, ``cl2_bank_lbuf`` -24 ps and
       ``cl2_bank_srsp`` -210 ps.
     - timing miss
     - The pLRU walk muxes each way bit from its own level in parallel. The
       prefetch-use unit compares the forwarded write sets with the set at
       P3, so its P4 row select comes from flops. Ports driven from a
       neighbour's stage flops, or feeding its flops through a gate or two,
       take the neighbour's share of the cycle (UNIT PORT BUDGETS in
       ``syn/cl2.sdc``, one reason per line).
     - ``make pnr``: ``cl2_plru``, ``cl2_bank_decide``,
       ``cl2_bank_pfuse``, ``cl2_bank_dcmd`` and ``cl2_bank_lbuf`` pass,
       ``cl2_bank_srsp`` misses by 26 ps (README). ``make test`` and a
       Yosys equivalence check of the pLRU walk: pass.
   * - ST-05
     - Units whose outputs come straight from registers need a hold buffer
       per output at BC, because a flop and the port buffer give about
       60 ps against the 87 ps output hold of the SDC. The resizer's limit
       of 20% of the instances stopped clock tree synthesis of
       ``cl2_bank_fix`` and ``cl2_bank_events``.
     - layout stop
     - These units may add buffers up to half their instance count
       (``HOLD_BOUND_UNITS`` in ``syn/config.mk``).
     - ``make pnr`` of ``cl2_bank_fix`` and ``cl2_bank_events``: pass.
   * - ST-06
     - The I/O port's write half was 45,165 cells at two banks, past what
       one layout run routes, because its 16 line-wide write slots were
       flops inside it.
     - layout size
     - The write half is its control (``cl2_io_wctl``) and one slot buffer
       per bank (``cl2_io_wbuf``), and ``cl2_io_wr`` only joins them. No
       cycle of the port changed.
     - ``syn/flow.sh size``: 6,280 and 21,247 cells. ``unit_io_port``, the
       top-level I/O tests and the write-slot tests
       (``top.io_slots_full_b4`` and the others of
       ``dv/top/cl2_io_slot_tests.svh``): pass.
   * - LH-01
     - Eight cores and the I/O port load one bank
       (``top.loaded_hit_io_write``, seed 153). Core ReadShareds of a line
       wait in its chain behind an I/O write parked for snoops. Once woken
       they replay one at a time, and each finds no copy, takes DataUnique
       and is snooped by the next reader. A core hit takes 1185 cycles.
     - target miss (loaded hit)
     - A ReadShared granted while another ReadShared or I/O read of its line
       waits in the chain gets DataShared and its core becomes a sharer. The
       MSHR file marks every entry ahead of a reader that chains, and a
       marked reader takes no snoop forward, so its grant is decided at P4.
       A ReadShared answered by its own fill keeps DataUnique.
     - ``top.loaded_hit_io_write``: 577 cycles (seeds 1153 and 2153: 602
       and 812), known failure, the rest being the parked write's wait to
       replay (RV-02). ``top.spec_loaded_hit_shared``: 109 cycles, known
       failure. ``a_reader_marked`` in ``cl2_mshr_chk``, and the
       ``protocol_3core_one_line`` model run.
   * - LH-02
     - ``top.loaded_hit_io_write``, seed 1153. An I/O write of a line with
       AWID 36 (AW at cycle 4229) gets its B at 4332, while core ReadShareds
       wait in the chain of an AWID 41 write of the same line (AW at 3912, B
       at 4931).
     - none (writes with different AWIDs are not ordered)
     - None in the bank. A trace of the P4 outcomes shows that the bank took
       the AWID 36 write 18 cycles before the AWID 41 write, which the I/O
       port held until the older burst of AWID 41 had completed. The
       interface document now gives the order at one line and says where it
       is free. The MSHR checker asserts that no entry retires while an
       older linked entry of its line waits.
     - ``a_line_order`` in ``cl2_mshr_chk``, over ``dv/bank`` and the
       top-level tests run: no failure.
   * - RV-07
     - Due MSHR entries closed the next read window to requests and took
       every other window, so MSHR reads could take up to half the windows.
       Three cores storing to shared lines (one CleanUnique replay each per
       rotation) and the I/O write replay give 4 MSHR reads per rotation, a
       rotation of 26 cycles and a core hit of 3 x 26 - 1 + 10 + 12 = 99
       cycles, 123 with seven storing cores.
     - target miss (loaded hit)
     - MSHR reads keep the turn quota of one window per three request
       grants while requests wait, and the due rule only orders them. An
       entry ages on every read that passes it. The read pointer moves only
       on a kept MSHR read, because a pick dropped for a request moved it
       past its entry and let one entry lose every turn to another that was
       due again in time for each MSHR window.
     - ``bank_arb_gap``, ``bank_arb_reach``, ``bank_arb_fix_room``,
       ``bank_hit_prove``, ``bank_load_prove``: pass. ``top.loaded_hit``
       (55 cycles) and the three ``top.loaded_hit_io`` tests: pass, with
       ``cl2_mshr_wait_chk`` bound to every bank arbiter.
   * - RV-08
     - The I/O write row gave no time from the grant to the B, and the
       loaded-hit sum did not charge the tag write of an I/O write's
       install.
     - gap
     - The tag write adds at most 3 cycles to the core figure, 96. No
       figure to the B is given, because the write waits for the L1s'
       snoop answers, for memory on a miss and for every older burst of its
       AWID. Its terms are listed under Worst hits under load.
     - ``top.loaded_hit_io_write``: known failure, 436, 333 and 321
       cycles at seeds 153, 1153 and 2153, every worst case a hit that
       meets a snoop of its own line. The worst hits without a snoop of
       their line are 202, 181 and 162 cycles.
   * - RV-09
     - With the old due rule, entries A, B and C due together take A, a
       request, B, a request, C, so C waits 3 + 2 x 2 + 1 = 8 windows, not
       the 6 written.
     - gap
     - The wait is restated for the turn quota as 4(*k* + 1) windows with
       *k* at most 34 for an entry that keeps its slot, 131 windows of
       which 99 go to requests. In the example C waits 12 windows.
     - ``cl2_mshr_wait_chk`` in every top-level test. ``top.loaded_hit``
       reports at most 10 requests and 15 reads passing an entry.
   * - RV-10
     - A read that misses its predicted way sends 8 and 9 cycles after P0,
       and an early read of the next window 7 and 8 cycles after its own P0
       two cycles later, so both would drive ``bank_rspd`` in one cycle. The
       documents did not say what prevents it.
     - gap (possible data corruption)
     - None needed in the RTL. The early read starts at P2 only when P4
       holds no request or send and the response port is free for both of
       its beats, and the read two cycles ahead is at P4 then. The rule is
       written under Arbitration.
     - ``bank_short`` (one user per data-port cycle, depth 25) and
       ``bank_hit_prove``: pass.
   * - RV-11
     - The interface gave 19 requests of other sources over ten sources,
       the architecture 16 over nine, with the prefetcher outside the
       rotation.
     - gap
     - Both give 16, because a prefetch takes only a slot that no other
       source can use. ``cl2_hit_wait_chk`` also checks that a waiting head
       sees at most 16 grants to other sources, besides the 603 cycles.
     - ``top.loaded_hit`` (at most 7 grants to others) and the
       ``top.loaded_hit_io`` tests: pass.
   * - RV-12
     - The I/O port may keep 32 read lines per bank open, as many as the
       bank has MSHRs, so it could fill every MSHR of a bank and a core hit
       would not be eligible until a miss retired.
     - target miss (unbounded wait)
     - The I/O port is not eligible at a bank while it holds 16
       (``IO_MSHR_LIMIT``) of its MSHRs, from a registered count. It holds
       at most 18.
     - ``top.io_read_stream``: pass, 49.0 reads in flight on average
       against 38.7. The other ``top.io_`` tests in all four builds and
       the ``top.loaded_hit_io`` tests: pass.
   * - RV-13
     - The SRSP drain bound did not count directory repairs, which go ahead
       of all non-read work, and said installs get at least one of four
       non-read cycles, which does not leave SRSP messages three of four.
     - gap
     - Installs get exactly one of four non-read cycles that no repair
       takes. Each repair adds 2 cycles to the drain, and the 44 cycles
       assume no uncorrectable grant, as the loaded-hit sum does.
     - none, text only
