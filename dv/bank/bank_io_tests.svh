// I/O PORT AND PREFETCH OPERATIONS
int io_serial;

function automatic int reads_of(line_t la);
  return env.ar_of_line.exists(la) ? env.ar_of_line[la] : 0;
endfunction

task automatic pf_send(line_t la, int core);
  io_op op = env.io_request(CL2_SRC_PF, CL2_BOP_PREFETCH, la, 1'b0, 6'(core));
  longint start = cycle;
  while (!op.done) begin
    step();
    if (cycle - start > cfg.progress_limit) finish_fail($sformatf("prefetch of %h never granted", la));
  end
endtask

// A prefetch is silent, so the test waits for memory and then for the install.
task automatic pf_settle();
  step(8);
  wait_quiet();
  step(16);
endtask

task automatic io_send(bit [2:0] opcode, line_t la, bit half, line_data_t wdata, bit [63:0] wstrb, output io_op op);
  op = env.io_request(CL2_SRC_IO, opcode, la, half, 6'(io_serial++ % 16));
  op.wdata = wdata;
  op.wstrb = wstrb;
endtask

task automatic io_wait(io_op op, string what);
  longint start = cycle;
  while (!op.done) begin
    step();
    if (cycle - start > cfg.progress_limit) finish_fail($sformatf("%s of %h not answered", what, op.line));
  end
endtask

task automatic io_read(line_t la, bit half, bit [1:0] status, string what);
  io_op op;
  io_send(CL2_BOP_IO_READ, la, half, '0, '0, op);
  io_wait(op, what);
  if (op.rsp_status != status)
    finish_fail($sformatf("%s of %h: status %0d, %0d expected", what, la, op.rsp_status, status));
  if (status == CL2_STATUS_OKAY && op.data != env.model.latest(la))
    finish_fail($sformatf("%s of %h returned stale data", what, la));
endtask

task automatic wait_ar_of(line_t la, int count);
  longint start = cycle;
  while (reads_of(la) < count) begin
    step();
    if (cycle - start > cfg.progress_limit) finish_fail($sformatf("no AR for %h", la));
  end
endtask

task automatic demand_hit(int core, line_t la, string why);
  bank_op op;
  int ar_before = reads_of(la);
  issue(core, CL2_REQ_READ_SHARED, la, op);
  wait_done(op);
  if (reads_of(la) != ar_before) finish_fail($sformatf("core %0d missed on %h %s", core, la, why));
  if (op.rsp_status != CL2_STATUS_OKAY) finish_fail($sformatf("core %0d %h status %0d", core, la, op.rsp_status));
endtask

task automatic quiet_setup();
  cfg.r_err_pct = 0;
  cfg.cross_pct = 0;
  cfg.store_on_grant_pct = 0;
  cfg.release_m_pct = 0;
  cfg.release_s_pct = 0;
endtask

task automatic set_mask_of(int source, bit [15:0] mask);
  env.pins.part_mask[source*16+:16] = mask;
  env.mask_write_request = 1;
  step(2);
endtask

// PREFETCH: MISS, INSTALL, FIRST DEMAND HIT AND DROPS
task automatic test_pf_basic();
  quiet_setup();
  for (int k = 0; k < 8; k++) begin
    line_t la = fresh_line(k % cfg.sets_used);
    int issued = env.stat_pf_issue;
    int useful = env.stat_pf_useful;
    bank_op op;
    pf_send(la, k);
    pf_settle();
    if (env.stat_pf_issue != issued + 1 || reads_of(la) != 1)
      finish_fail($sformatf("prefetch of %h: %0d issue events, %0d ARs", la, env.stat_pf_issue - issued,
                            reads_of(la)));
    issue(k, CL2_REQ_READ_SHARED, la, op);
    wait_done(op);
    if (reads_of(la) != 1) finish_fail($sformatf("demand read of prefetched %h went to memory", la));
    if (op.rsp_opcode != CL2_RSP_DATA_UNIQUE)
      finish_fail($sformatf("prefetched %h answered %s, so the prefetch left an L1 holder", la,
                            cl2_ref_model::rsp_name(op.rsp_opcode)));
    step(6);
    if (env.stat_pf_useful != useful + 1) finish_fail($sformatf("first demand hit on %h not counted useful", la));
    // the first demand hit trains the prefetcher like a miss, once
    if (!env.miss_reports.exists(la) || env.miss_reports[la] != 1 || env.miss_report_core[la] != k)
      finish_fail($sformatf("first demand hit of core %0d on prefetched %h not reported for training", k, la));
    demand_hit((k + 1) % CL2_NCORE, la, "after its prefetch");
    step(6);
    if (env.stat_pf_useful != useful + 1) finish_fail($sformatf("second demand hit on %h counted useful", la));
    if (env.miss_reports[la] != 1) finish_fail($sformatf("second demand hit on %h reported for training", la));
    pf_send(la, k);
    pf_settle();
    if (env.stat_pf_issue != issued + 1 || reads_of(la) != 1)
      finish_fail($sformatf("prefetch of cached %h was not dropped", la));
  end
endtask

// PREFETCH AND DEMAND ON ONE LINE, FILL ERROR, PARTITION MASK
task automatic test_pf_chain();
  line_t la;
  bank_op op;
  int issued;
  int useful;
  quiet_setup();

  // a demand read waits behind the prefetch and then hits
  la = fresh_line(0);
  useful = env.stat_pf_useful;
  env.hold_line[la] = 1;
  pf_send(la, 2);
  wait_ar_of(la, 1);
  issue(3, CL2_REQ_READ_SHARED, la, op);
  step(60);
  if (op.responded) finish_fail($sformatf("demand read of %h answered before the prefetch fill", la));
  env.hold_line.delete(la);
  wait_done(op);
  step(6);
  if (reads_of(la) != 1) finish_fail($sformatf("%h read %0d times", la, reads_of(la)));
  if (env.stat_pf_useful != useful + 1) finish_fail("demand read behind a prefetch not counted useful");

  // a prefetch behind a demand miss is dropped
  la = fresh_line(1);
  issued = env.stat_pf_issue;
  env.hold_line[la] = 1;
  issue(4, CL2_REQ_READ_SHARED, la, op);
  wait_ar_of(la, 1);
  pf_send(la, 4);
  step(20);
  env.hold_line.delete(la);
  wait_done(op);
  pf_settle();
  if (env.stat_pf_issue != issued || reads_of(la) != 1)
    finish_fail($sformatf("prefetch behind a demand miss of %h issued", la));

  // a failed prefetch fill is logged and leaves nothing behind
  la = fresh_line(2);
  env.force_err[la] = 2'b11;
  pf_send(la, 5);
  pf_settle();
  if (env.fill_err_pending.exists(la) && env.fill_err_pending[la] != 0)
    finish_fail($sformatf("failed prefetch fill of %h not logged", la));
  issue(5, CL2_REQ_READ_SHARED, la, op);
  wait_done(op);
  if (reads_of(la) != 2 || op.rsp_status != CL2_STATUS_OKAY)
    finish_fail($sformatf("demand after a failed prefetch of %h: %0d ARs, status %0d", la, reads_of(la),
                          op.rsp_status));

  // prefetches allocate under the mask of their core
  begin
    line_t first = fresh_line(3);
    line_t second = fresh_line(3);
    set_mask_of(6, 16'h0001);
    pf_send(first, 6);
    pf_settle();
    pf_send(second, 6);
    pf_settle();
    set_mask_of(6, 16'h0000);
    issue(0, CL2_REQ_READ_SHARED, first, op);
    wait_done(op);
    if (reads_of(first) != 2) finish_fail("prefetch for core 6 ignored the core's one-way mask");
    demand_hit(1, second, "after a prefetch under a one-way mask");
  end
  require(env.stat_pf_issue, 4, "prefetch issued");
endtask

// I/O READ: MISS, HITS, SNOOPED OWNER, MASK 8, FILL ERROR
task automatic test_io_read();
  line_t la;
  bank_op op;
  int snoops;
  quiet_setup();

  // a miss installs with no L1 holder
  for (int k = 0; k < 4; k++) begin
    la = fresh_line(k % cfg.sets_used);
    io_read(la, 1'(k), CL2_STATUS_OKAY, "I/O read miss");
    if (reads_of(la) != 1) finish_fail($sformatf("I/O read miss of %h: %0d ARs", la, reads_of(la)));
    issue(k, CL2_REQ_READ_SHARED, la, op);
    wait_done(op);
    if (reads_of(la) != 1 || op.rsp_opcode != CL2_RSP_DATA_UNIQUE)
      finish_fail($sformatf("ReadShared after an I/O read of %h: %0d ARs, %s", la, reads_of(la),
                            cl2_ref_model::rsp_name(op.rsp_opcode)));
  end

  // a hit on shared copies snoops nobody and changes no directory state
  la = fresh_line(0);
  issue(0, CL2_REQ_READ_SHARED, la, op);
  wait_done(op);
  issue(1, CL2_REQ_READ_SHARED, la, op);
  wait_done(op);
  wait_quiet();
  snoops = env.stat_snoops;
  for (int k = 0; k < 2; k++) io_read(la, 1'(k), CL2_STATUS_OKAY, "I/O read of a shared line");
  step(10);
  if (env.stat_snoops != snoops) finish_fail("I/O read of a shared line snooped");
  issue(2, CL2_REQ_READ_SHARED, la, op);
  wait_done(op);
  if (op.rsp_opcode != CL2_RSP_DATA_SHARED) finish_fail("sharers lost after an I/O read");

  // a dirty owner is snooped and its data returned
  for (int k = 0; k < 4; k++) begin
    la = fresh_line(k % cfg.sets_used);
    issue(2 + k, CL2_REQ_READ_UNIQUE, la, op);
    wait_done(op);
    if (k[0]) env.store(2 + k, la);
    wait_quiet();
    snoops = env.stat_snoops;
    io_read(la, 1'(k >> 1), CL2_STATUS_OKAY, k[0] ? "I/O read of a dirty line" : "I/O read of an owned line");
    wait_quiet();
    if (env.stat_snoops != snoops + 1) finish_fail($sformatf("I/O read of owned %h: %0d snoops", la,
                                                            env.stat_snoops - snoops));
    issue(0, CL2_REQ_READ_UNIQUE, la, op);
    wait_done(op);
    if (reads_of(la) != 1) finish_fail($sformatf("owned %h read from memory again", la));
  end

  // I/O misses allocate under mask 8
  begin
    line_t first = fresh_line(3);
    line_t second = fresh_line(3);
    set_mask_of(8, 16'h0002);
    io_read(first, 1'b0, CL2_STATUS_OKAY, "I/O read under mask 8");
    io_read(second, 1'b1, CL2_STATUS_OKAY, "I/O read under mask 8");
    set_mask_of(8, 16'h0000);
    io_read(first, 1'b0, CL2_STATUS_OKAY, "I/O read after eviction");
    if (reads_of(first) != 2) finish_fail("I/O read ignored the one-way mask 8");
  end

  // a failed fill answers BUS_ERR and caches nothing
  la = fresh_line(1);
  env.force_err[la] = 2'b01;
  io_read(la, 1'b0, CL2_STATUS_BUS_ERR, "I/O read with a failed fill");
  io_read(la, 1'b1, CL2_STATUS_OKAY, "I/O read after a failed fill");
  if (reads_of(la) != 2) finish_fail($sformatf("%h: %0d ARs after a failed fill", la, reads_of(la)));
endtask

// I/O WRITES
// The written line must replace every copy and be what the next reader gets.
task automatic io_write_round(bit full);
  line_t la = fresh_line(0);
  line_data_t wdata = {16{$urandom()}};
  bit [63:0] wstrb = full ? '1 : 64'h00ff_0000_f0f0_0001;
  line_data_t expect_data = env.model.latest(la);
  bank_op op;
  io_op wr;
  issue(1, CL2_REQ_READ_SHARED, la, op);
  wait_done(op);
  issue(2, CL2_REQ_READ_SHARED, la, op);
  wait_done(op);
  wait_quiet();
  for (int b = 0; b < 64; b++) if (wstrb[b]) expect_data[b*8+:8] = wdata[b*8+:8];
  io_send(full ? CL2_BOP_IO_WRITE : CL2_BOP_IO_MERGE, la, 1'b0, wdata, wstrb, wr);
  io_wait(wr, full ? "I/O write" : "I/O merge");
  if (wr.rsp_status != CL2_STATUS_OKAY) finish_fail($sformatf("I/O write of %h answered status %0d", la,
                                                              wr.rsp_status));
  env.model.line(la).latest = expect_data;
  wait_quiet();
  for (int c = 1; c < 3; c++)
    if (env.agents[c].at(la).state != MESI_I) finish_fail($sformatf("core %0d kept %h after an I/O write", c, la));
  io_read(la, 1'b0, CL2_STATUS_OKAY, "I/O read after an I/O write");
endtask

task automatic test_io_write();
  quiet_setup();
  for (int k = 0; k < 4; k++) io_write_round(1'b1);
endtask

task automatic test_io_merge();
  quiet_setup();
  for (int k = 0; k < 4; k++) io_write_round(1'b0);
endtask

// I/O writes and merges on absent, owned, failing and uncorrectable lines
task automatic io_write_op(bit full, line_t la, bit [1:0] status, string what);
  line_data_t wdata = {16{$urandom()}};
  bit [63:0] wstrb = full ? '1 : {$urandom(), $urandom()};
  line_data_t expect_data = env.model.latest(la);
  io_op wr;
  for (int b = 0; b < 64; b++) if (wstrb[b]) expect_data[b*8+:8] = wdata[b*8+:8];
  io_send(full ? CL2_BOP_IO_WRITE : CL2_BOP_IO_MERGE, la, 1'b0, wdata, wstrb, wr);
  io_wait(wr, what);
  if (wr.rsp_status != status)
    finish_fail($sformatf("%s of %h: status %0d, %0d expected", what, la, wr.rsp_status, status));
  if (status == CL2_STATUS_OKAY) env.model.line(la).latest = expect_data;
  wait_quiet();
  if (env.model.holders(la) != 0) finish_fail($sformatf("%s of %h left an L1 copy", what, la));
endtask

task automatic test_io_write_cases();
  bank_op op;
  int reads;
  quiet_setup();
  cfg.store_on_grant_pct = 0;
  for (int round = 0; round < 3; round++) begin
    line_t la = fresh_line(round % SETS);
    line_t lb = fresh_line(round % SETS);
    line_t lc = fresh_line(round % SETS);
    line_t ld = fresh_line(round % SETS);

    // absent: a whole-line write reads no memory, a merge fills first
    reads = reads_of(la);
    io_write_op(1'b1, la, CL2_STATUS_OKAY, "I/O write of an absent line");
    if (reads_of(la) != reads) finish_fail($sformatf("I/O write of absent %h read memory", la));
    io_read(la, 1'b0, CL2_STATUS_OKAY, "read after a whole-line write");
    io_write_op(1'b0, lb, CL2_STATUS_OKAY, "I/O merge of an absent line");
    io_read(lb, 1'b1, CL2_STATUS_OKAY, "read after a merge");

    // a modified copy in an L1 is taken first
    issue(3, CL2_REQ_READ_UNIQUE, lc, op);
    wait_done(op);
    env.store(3, lc);
    io_write_op(1'b0, lc, CL2_STATUS_OKAY, "I/O merge of a modified line");
    issue(4, CL2_REQ_READ_SHARED, lc, op);
    wait_done(op);
    drop_all();

    // a failed fill leaves the line out
    env.force_err[ld] = 2'b10;
    io_write_op(1'b0, ld, CL2_STATUS_BUS_ERR, "I/O merge with a failed fill");
    if (way_of(ld) >= 0) finish_fail($sformatf("%h installed after a failed fill", ld));
    io_read(ld, 1'b0, CL2_STATUS_OKAY, "read after a failed merge");

    // an uncorrectable word refuses a merge and a whole write of the line
    inject_double(la, $urandom_range(7, 0), 1);
    io_write_op(1'b0, la, CL2_STATUS_ECC_ERR, "I/O merge of an uncorrectable line");
    io_write_op(1'b1, la, CL2_STATUS_ECC_ERR, "I/O write over an uncorrectable line");
    io_read(la, 1'b0, CL2_STATUS_ECC_ERR, "read after a refused whole write");
    evict_line(la);
    env.model.poisoned.delete(la);
    io_read(la, 1'b0, CL2_STATUS_OKAY, "read after the eviction");
    drop_all();
  end
endtask

// DECERR FILLS
// An I/O read or merge whose fill returned DECERR is answered DEC_ERR, one
// that returned SLVERR BUS_ERR, and a core read BUS_ERR for either.
task automatic test_io_decerr();
  bank_op op;
  cfg.r_err_pct = 0;
  for (int k = 0; k < 4; k++) begin
    line_t la = fresh_line(k % SETS);
    line_t lb = fresh_line((k + 1) % SETS);
    line_t lc = fresh_line((k + 2) % SETS);
    env.force_err[la] = (k % 2) ? 2'b01 : 2'b10;
    env.force_dec[la] = 1;
    io_read(la, 1'(k), CL2_STATUS_DEC_ERR, "I/O read with a DECERR fill");
    env.force_err[la] = 2'b11;
    io_read(la, 1'(k), CL2_STATUS_BUS_ERR, "I/O read with an SLVERR fill");
    io_read(la, 1'(k), CL2_STATUS_OKAY, "I/O read after failed fills");
    env.force_err[lb] = 2'b11;
    env.force_dec[lb] = 1;
    io_write_op(1'b0, lb, CL2_STATUS_DEC_ERR, "I/O merge with a DECERR fill");
    if (way_of(lb) >= 0) finish_fail($sformatf("%h installed after a DECERR fill", lb));
    env.force_err[lc] = 2'b01;
    env.force_dec[lc] = 1;
    issue(k, CL2_REQ_READ_SHARED, lc, op);
    wait_done(op);
    expect_status(op, CL2_STATUS_BUS_ERR, "core read with a DECERR fill");
    drop_all();
  end
endtask

task automatic run_io_test(string name);
  case (name)
    "pf_basic": test_pf_basic();
    "pf_chain": test_pf_chain();
    "io_read": test_io_read();
    "io_write": test_io_write();
    "io_merge": test_io_merge();
    "io_write_cases": test_io_write_cases();
    "io_decerr": test_io_decerr();
    default: run_fix_test(name);
  endcase
endtask
