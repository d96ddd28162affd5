// HELPERS
int tag_serial;
int reset_cycles;
bit passed;

// Printed after the simulator's own $finish message, so that it is the last line
final if (passed) $display("TEST PASSED");

function automatic line_t fresh_line(int set);
  line_t la;
  tag_serial++;
  la = cl2_line_of(CL2_BANK_ID_W'(BANK_ID), CL2_SET_W'(set), CL2_TAG_W'(tag_serial * 40503 + (tag_serial << 9)));
  if (cl2_bank_of(la) != CL2_BANK_ID_W'(BANK_ID) || cl2_set_of(la) != CL2_SET_W'(set))
    finish_fail($sformatf("line %h does not map back to bank %0d set %0d", la, BANK_ID, set));
  return la;
endfunction

// A directed test that never reached its case fails instead of passing.
function automatic void require(int count, int minimum, string what);
  if (count < minimum) finish_fail($sformatf("scenario not reached: %s %0d times, at least %0d needed", what, count,
                                             minimum));
endfunction

function automatic void build_pool();
  for (int s = 0; s < cfg.sets_used; s++)
    for (int k = 0; k < cfg.lines_per_set; k++) env.add_line(fresh_line(s), s);
endfunction

function automatic string list_text(int values[$]);
  string text = "";
  foreach (values[i]) text = {text, $sformatf(" %0d", values[i])};
  return text;
endfunction

task automatic step(int cycles = 1);
  repeat (cycles) @(negedge clk);
endtask

task automatic wait_quiet();
  longint start = cycle;
  step();
  while (!env.quiet()) begin
    step();
    if (cycle - start > 4 * cfg.progress_limit) finish_fail("testbench never quiesced");
  end
endtask

task automatic issue(int core, bit [1:0] opcode, line_t la, output bank_op op);
  int tries = 0;
  op = env.request(core, opcode, la, 1'($urandom_range(1, 0)));
  while (op == null) begin
    step();
    if (++tries > cfg.progress_limit)
      finish_fail($sformatf("core %0d could not issue %s %h", core, cl2_ref_model::req_name(opcode), la));
    op = env.request(core, opcode, la, 1'($urandom_range(1, 0)));
  end
endtask

task automatic wait_done(bank_op op);
  while (!op.done) step();
endtask

task automatic wait_ar(bank_op op);
  while (op.t_ar < 0) step();
endtask

task automatic drop_all();
  while (env.release_all() != 0) step();
  wait_quiet();
endtask

task automatic set_masks(bit [15:0] mask);
  for (int c = 0; c < CL2_NCORE; c++) env.pins.part_mask[c*16+:16] = mask;
  env.mask_write_request = 1;
  step(2);
endtask

// A waiter whose own fill failed is answered with BUS_ERR without a way.
task automatic expect_waiting(bank_op ops[$], string why);
  foreach (ops[i])
    if (ops[i].responded && ops[i].rsp_status == CL2_STATUS_OKAY)
      finish_fail($sformatf("core %0d %h answered while %s", ops[i].core, ops[i].line, why));
endtask

task automatic wait_all(bank_op ops[$], int limit, string why);
  longint start = cycle;
  foreach (ops[i])
    while (!ops[i].done) begin
      step();
      if (cycle - start > limit)
        finish_fail($sformatf("core %0d %h not done %0d cycles after %s", ops[i].core, ops[i].line, limit, why));
    end
endtask

task automatic reset_bank(int cycles);
  rst_n = 0;
  step(cycles);
  rst_n = 1;
  reset_release = cycle;
  while (!bank_init_done) begin
    step();
    if (cycle - reset_release > SETS + 8) finish_fail("bank_init_done not set within SETS + 8 cycles of reset");
  end
  $display("bank_init_done %0d cycles after reset release", cycle - reset_release);
endtask

// RANDOM TRAFFIC
task automatic run_random();
  env.generating = 1;
  while (env.generating) step();
endtask

task automatic test_smoke();
  cfg.ops = 400;
  cfg.issue_pm = 40;
  run_random();
endtask

task automatic test_wb_cross_snoop();
  cfg.cross_pct = 70;
  env.cu_cross_pct = 0;
  cfg.release_m_pct = 40;
  run_random();
  require(env.stat_cross_release, 20, "WriteBack or Evict crossing a snoop");
endtask

task automatic test_cu_cross_backinv();
  cfg.cross_pct = 80;
  env.cu_cross_pct = 90;
  cfg.read_unique_pct = 10;
  cfg.clean_unique_pct = 60;
  run_random();
  require(env.stat_cross_upgrade, 20, "CleanUnique crossing a SnpInvalidate");
  require(env.stat_upgrade_data, 5, "CleanUnique answered with DataUnique");
endtask

task automatic test_srsp_load();
  cfg.issue_pm = 300;
  cfg.release_m_pct = 90;
  cfg.release_s_pct = 90;
  cfg.store_pct = 80;
  cfg.read_unique_pct = 60;
  cfg.r_lat_min = 20;
  cfg.r_lat_max = 60;
  cfg.snp_delay_max = 1;
  cfg.rsp_delay_max = 1;
  run_random();
endtask

task automatic test_dr03_mshr();
  cfg.read_unique_pct = 100;
  cfg.store_on_grant_pct = 100;
  cfg.r_lat_min = 3;
  cfg.r_lat_max = 8;
  cfg.r_gap_pct = 0;
  cfg.r_err_pct = 0;
  cfg.rsp_delay_max = 0;
  cfg.ack_delay_max = 0;
  cfg.release_m_pct = 60;
  env.release_after_ack_pct = 100;
  run_random();
endtask

// UNLOADED LATENCY
// A hit whose predicted way is right takes 7 cycles at the bank, any other
// hit 8. Hits are grouped by whether the previous access to the set was to
// the same line, which is where a most-recently-used predictor is right.
task automatic measure_hit(int core, line_t la, bit [2:0] opcode, ref int hits[$]);
  bank_op op;
  step(30);
  issue(core, CL2_REQ_READ_SHARED, la, op);
  wait_done(op);
  hits.push_back(int'(op.t_grant - op.t_p0));
  if (op.rsp_opcode != opcode)
    finish_fail($sformatf("ReadShared hit on %h answered %s, %s expected", la, cl2_ref_model::rsp_name(op.rsp_opcode),
                          cl2_ref_model::rsp_name(opcode)));
endtask

task automatic test_hit_latency();
  bank_op op;
  int same_way[$];
  int other_way[$];
  int to_ar[$];
  int r_to_rsp[$];
  cfg.r_gap_pct = 0;
  cfg.r_err_pct = 0;
  cfg.ar_ready_pct = 100;
  cfg.rsp_delay_max = 0;
  cfg.ack_delay_max = 0;
  cfg.snp_delay_max = 1;
  cfg.srsp_idle_pct = 0;
  cfg.store_on_grant_pct = 0;
  cfg.e_data_pct = 0;
  cfg.cross_pct = 0;
  env.fixed_latency = 20;
  for (int k = 0; k < 8; k++) begin
    int set = (k * 37) % SETS;
    line_t la = fresh_line(set);
    line_t lb = fresh_line(set);

    // misses
    for (int i = 0; i < 2; i++) begin
      step(30);
      env.r_to_rsp.delete();
      issue(i, CL2_REQ_READ_SHARED, (i == 0) ? la : lb, op);
      wait_done(op);
      to_ar.push_back(int'(op.t_ar - op.t_p0));
      r_to_rsp.push_back((env.r_to_rsp.size() != 0) ? int'(env.r_to_rsp[0]) : -1);
      wait_quiet();
    end
    drop_all();

    // uncached line, same way as the last access, then the other way
    measure_hit(2, lb, CL2_RSP_DATA_UNIQUE, same_way);
    drop_all();
    measure_hit(3, la, CL2_RSP_DATA_UNIQUE, other_way);
    drop_all();
    measure_hit(4, lb, CL2_RSP_DATA_UNIQUE, other_way);
    drop_all();

    // shared line
    issue(5, CL2_REQ_READ_SHARED, la, op);
    wait_done(op);
    issue(6, CL2_REQ_READ_SHARED, la, op);
    wait_done(op);
    wait_quiet();
    measure_hit(7, la, CL2_RSP_DATA_SHARED, same_way);
    drop_all();
  end
  $display("LATENCY hit after the same way, P0 to first beat:%s", list_text(same_way));
  $display("LATENCY hit after another way, P0 to first beat:%s", list_text(other_way));
  $display("LATENCY miss, P0 to AR handshake:%s", list_text(to_ar));
  $display("LATENCY miss, R beat 0 to first beat:%s", list_text(r_to_rsp));
  foreach (same_way[i])
    if (same_way[i] > 8 || same_way[i] < 7)
      finish_fail($sformatf("unloaded hits outside 7..8 cycles at the bank:%s", list_text(same_way)));
  foreach (other_way[i])
    if (other_way[i] > 8 || other_way[i] < 7)
      finish_fail($sformatf("unloaded hits outside 7..8 cycles at the bank:%s", list_text(other_way)));
  foreach (to_ar[i]) if (to_ar[i] > 4) finish_fail($sformatf("miss to AR %0d cycles, 4 allowed", to_ar[i]));
  foreach (r_to_rsp[i])
    if (r_to_rsp[i] != 1) finish_fail($sformatf("idle fill not forwarded in one cycle:%s", list_text(r_to_rsp)));
endtask

// SNOOPED HIT LATENCY
// One core holds a line, then another core reads it. When the owner's copy
// is dirty its snoop response data goes straight to the reader, otherwise
// the reader is answered from the line buffer that took the array read of
// its first pass. The owner answers a snoop in the cycle after it arrives.
int sfwd_count;
int lb_answer_count;

int ecc_hold_count;

always @(posedge clk)
  if (rst_n) begin
    if (dut.u_pipe.v_p4 && dut.u_pipe.req_p4 && dut.u_pipe.hold_line_p4 && dut.u_pipe.dec_replay)
      ecc_hold_count <= ecc_hold_count + 1;
    if (dut.u_pipe.pipe_p4_sfwd) sfwd_count <= sfwd_count + 1;
    if (dut.u_pipe.v_p4 && dut.u_pipe.lbhit_p4 && dut.u_pipe.dec_data) lb_answer_count <= lb_answer_count + 1;
  end

task automatic snooped_round(bit dirty, bit [1:0] opcode, ref int latency[$]);
  bank_op op;
  for (int k = 0; k < 8; k++) begin
    line_t la = fresh_line((k * 37 + int'(dirty) * 5 + int'(opcode)) % SETS);
    int owner = k % CL2_NCORE;
    int reader = (k + 3) % CL2_NCORE;
    step(30);
    issue(owner, CL2_REQ_READ_UNIQUE, la, op);
    wait_done(op);
    if (dirty) env.store(owner, la);
    wait_quiet();
    issue(reader, opcode, la, op);
    wait_done(op);
    latency.push_back(int'(op.t_grant - op.t_p0));
    if (op.rsp_status != CL2_STATUS_OKAY)
      finish_fail($sformatf("snooped hit on %h answered with status %0d", la, op.rsp_status));
    wait_quiet();
    drop_all();
  end
endtask

task automatic test_snooped_hit();
  int dirty_shared[$];
  int dirty_unique[$];
  int clean_shared[$];
  int sfwd_before;
  cfg.r_gap_pct = 0;
  cfg.r_err_pct = 0;
  cfg.rsp_delay_max = 0;
  cfg.ack_delay_max = 0;
  cfg.snp_delay_max = 1;
  cfg.srsp_idle_pct = 0;
  cfg.store_on_grant_pct = 0;
  cfg.e_data_pct = 0;
  cfg.cross_pct = 0;
  env.fixed_latency = 20;
  sfwd_before = sfwd_count;
  snooped_round(1, CL2_REQ_READ_SHARED, dirty_shared);
  snooped_round(1, CL2_REQ_READ_UNIQUE, dirty_unique);
  if (sfwd_count - sfwd_before != dirty_shared.size() + dirty_unique.size())
    finish_fail($sformatf("%0d of %0d dirty snooped hits answered with the owner's data", sfwd_count - sfwd_before,
                          dirty_shared.size() + dirty_unique.size()));
  snooped_round(0, CL2_REQ_READ_SHARED, clean_shared);
  require(lb_answer_count, clean_shared.size(), "snooped hit answered from the line buffer");
  $display("LATENCY snooped ReadShared hit, dirty owner, P0 to first beat:%s", list_text(dirty_shared));
  $display("LATENCY snooped ReadUnique hit, dirty owner, P0 to first beat:%s", list_text(dirty_unique));
  $display("LATENCY snooped ReadShared hit, clean owner, P0 to first beat:%s", list_text(clean_shared));
endtask

// INSTALL AFTER A WRITEBACK MERGE
// A WriteBack that merges into an MSHR moves its line to line buffer B. An
// install picked in that cycle must keep off a line-buffer-B send whose
// reads fall on the install's. Snooped clean hits make the sends.
int merge_pick_count;

always @(posedge clk)
  if (rst_n && dut.u_arb.i_take && dut.pipe_p4_merge && dut.pipe_p4_merge_data &&
      (dut.pipe_p4_merge_mshr == dut.u_arb.ipick))
    merge_pick_count <= merge_pick_count + 1;

task automatic test_merge_install();
  cfg.issue_pm = 300;
  cfg.read_unique_pct = 50;
  cfg.clean_unique_pct = 20;
  cfg.store_on_grant_pct = 100;
  cfg.release_m_pct = 70;
  cfg.e_data_pct = 0;
  cfg.r_lat_min = 3;
  cfg.r_lat_max = 12;
  cfg.r_gap_pct = 0;
  cfg.r_err_pct = 0;
  cfg.rsp_delay_max = 0;
  cfg.ack_delay_max = 0;
  cfg.snp_delay_max = 1;
  env.release_after_ack_pct = 100;
  run_random();
  require(merge_pick_count, 10, "install picked in the cycle of a WriteBack merge into its MSHR");
  require(lb_answer_count, 20, "snooped hit answered from line buffer B");
endtask

// LOADED HIT
// Every core reads its own resident lines as fast as its credits allow, so
// every request is a hit without snoops. Each grant is followed by an Evict,
// or by a store and a WriteBack when dirty is set. The latency is counted as
// the core would see it: the pool entry is cycle 1 and the core port adds one
// cycle after the bank's first beat.
task automatic loaded_round(bit dirty, ref int worst, ref int percent);
  line_t own[CL2_NCORE][$];
  bank_op op;
  bank_op ops[$];
  longint start;
  int delivered = 0;
  for (int c = 0; c < CL2_NCORE; c++)
    for (int i = 0; i < 24; i++) begin
      own[c].push_back(fresh_line((c * 24 + i) % SETS));
      issue(c, CL2_REQ_READ_SHARED, own[c][i], op);
    end
  wait_quiet();
  drop_all();

  env.release_after_ack_pct = 100;
  env.store_before_release = dirty;
  start = env.now;
  repeat (3000) begin
    step();
    for (int c = 0; c < CL2_NCORE; c++) begin
      line_t la = own[c][$urandom_range(own[c].size() - 1, 0)];
      if (env.agents[c].pool.size() >= CL2_REQ_CREDITS || env.agents[c].at(la).busy != null ||
          env.agents[c].at(la).state != MESI_I)
        continue;
      op = env.request(c, CL2_REQ_READ_SHARED, la, 1'($urandom_range(1, 0)));
      if (op != null) ops.push_back(op);
    end
  end
  env.release_after_ack_pct = 0;
  wait_quiet();
  foreach (ops[i]) begin
    int latency = int'(ops[i].t_grant - ops[i].t_create) + 2;
    if (ops[i].t_grant >= start + 100 && ops[i].t_grant < start + 3000) delivered++;
    if (latency > worst) worst = latency;
    if (ops[i].rsp_opcode != CL2_RSP_DATA_UNIQUE)
      finish_fail($sformatf("loaded hit on uncached %h answered %s", ops[i].line, cl2_ref_model::rsp_name(
                            ops[i].rsp_opcode)));
  end
  // one line per two cycles is the data-array bandwidth
  percent = delivered * 100 / ((3000 - 100) / 2);
  if (dirty) $display("LOADED store hits with WriteBack: %0d hits, worst request to first beat %0d cycles, %0d%% of bandwidth",
                      ops.size(), worst, percent);
  else $display("LOADED read hits with Evict: %0d hits, worst request to first beat %0d cycles, %0d%% of bandwidth",
                ops.size(), worst, percent);
endtask

task automatic test_loaded_hit();
  int worst_clean = 0;
  int worst_dirty = 0;
  int percent_clean;
  int percent_dirty;
  cfg.rsp_delay_max = 0;
  cfg.ack_delay_max = 0;
  cfg.snp_delay_max = 0;
  cfg.srsp_idle_pct = 0;
  cfg.cross_pct = 0;
  cfg.store_on_grant_pct = 0;
  cfg.r_err_pct = 0;
  loaded_round(0, worst_clean, percent_clean);
  loaded_round(1, worst_dirty, percent_dirty);
  if (worst_clean > 96 || worst_dirty > 96)
    finish_fail($sformatf("loaded hit over 96 cycles: %0d read, %0d store", worst_clean, worst_dirty));
  if (percent_clean < 90 || percent_dirty < 90)
    finish_fail($sformatf("hit bandwidth under 90%%: %0d%% read, %0d%% store", percent_clean, percent_dirty));
endtask

// DR-01: second ReadShared around the first grant of a miss
task automatic test_dr01();
  int offsets[$];
  cfg.r_gap_pct = 0;
  cfg.r_err_pct = 0;
  cfg.ar_ready_pct = 100;
  cfg.rsp_delay_max = 0;
  cfg.ack_delay_max = 2;
  cfg.store_on_grant_pct = 100;
  env.fixed_latency = 12;
  for (int rep = 0; rep < 3; rep++)
    for (int k = -4; k <= 8; k++) begin
      line_t la = fresh_line((k + 4) % SETS);
      bank_op first, second;
      longint target;
      issue(0, CL2_REQ_READ_SHARED, la, first);
      wait_ar(first);
      // beat 0 of the fill is on axm_r 12 cycles after AR and forwarded one cycle later
      target = first.t_ar + 13 + k;
      while (env.now < target - 2) step();
      issue(1 + rep, CL2_REQ_READ_SHARED, la, second);
      wait_done(first);
      wait_done(second);
      offsets.push_back(int'(second.t_p0 - first.t_grant));
      drop_all();
    end
  $display("DR-01 second request P0 minus first grant:%s", list_text(offsets));
endtask

// DR-02 and the pinned set: fills with gaps and errors while every allowed way is pinned
task automatic pinned_round(int set, int misses, bit hold);
  bank_op op;
  bank_op ops[$];
  line_t held[$];
  line_t forced[$];
  for (int i = 0; i < 16; i++) begin
    issue(i % CL2_NCORE, CL2_REQ_READ_SHARED, fresh_line(set), op);
  end
  wait_quiet();
  for (int n = 0; n < misses; n++) begin
    line_t la = fresh_line(set);
    int kind = $urandom_range(5, 0);
    if (kind == 0) begin
      env.force_err[la] = 2'b10;
      forced.push_back(la);
    end else if (kind == 1) begin
      env.force_err[la] = 2'b01;
      forced.push_back(la);
    end
    if (hold) begin
      env.hold_line[la] = 1;
      held.push_back(la);
    end
    issue(n % CL2_NCORE, $urandom_range(1, 0) ? CL2_REQ_READ_UNIQUE : CL2_REQ_READ_SHARED, la, op);
    ops.push_back(op);
  end
  if (hold) begin
    step(300);
    held.shuffle();
    foreach (held[i]) begin
      env.hold_line.delete(held[i]);
      step($urandom_range(30, 1));
      // refill behind the returning fills so new misses wait for the pins
      if (i % 2 == 0) begin
        issue($urandom_range(CL2_NCORE - 1, 0), CL2_REQ_READ_UNIQUE, fresh_line(set), op);
        ops.push_back(op);
      end
    end
  end
  wait_all(ops, cfg.progress_limit, "the pinned round started");
  foreach (ops[i])
    foreach (forced[j])
      if (ops[i].line == forced[j] && ops[i].rsp_status != CL2_STATUS_BUS_ERR)
        finish_fail($sformatf("core %0d %h: fill failed, status %0d", ops[i].core, forced[j], ops[i].rsp_status));
  drop_all();
endtask

task automatic test_dr02();
  cfg.r_lat_min = 20;
  cfg.r_lat_max = 150;
  cfg.r_gap_pct = 60;
  cfg.r_gap_max = 8;
  cfg.r_err_pct = 0;
  cfg.interleave_pct = 60;
  for (int round = 0; round < 8; round++) begin
    set_masks((round % 2 == 0) ? 16'h0003 : 16'h0000);
    pinned_round(round % SETS, (round % 2 == 0) ? 8 : 16, 0);
  end
  set_masks(0);
  require(env.stat_err_beat1, 1, "fill with SLVERR on beat 1 only");
  require(env.stat_r_gaps, 8, "fill with a gap between R beats");
  require(env.stat_bus_err, 1, "BUS_ERR grant");
endtask

task automatic test_pinned_set();
  cfg.r_lat_min = 5;
  cfg.r_lat_max = 60;
  cfg.r_gap_pct = 40;
  cfg.interleave_pct = 60;
  cfg.r_err_pct = 0;
  for (int round = 0; round < 4; round++) pinned_round(round % SETS, 16, 1);
endtask

// DR-03: WriteBack crossing a back-invalidation
task automatic test_dr03_backinv();
  bank_op op;
  cfg.cross_pct = 100;
  env.cu_cross_pct = 0;
  for (int round = 0; round < 8; round++) begin
    int set = round % SETS;
    line_t la = fresh_line(set);
    issue(0, CL2_REQ_READ_UNIQUE, la, op);
    wait_done(op);
    env.store(0, la);
    for (int i = 0; i < 24; i++) issue(1 + i % 7, (i % 3 == 0) ? CL2_REQ_READ_UNIQUE : CL2_REQ_READ_SHARED,
                                       fresh_line(set), op);
    wait_quiet();
    issue(1, CL2_REQ_READ_SHARED, la, op);
    wait_done(op);
    drop_all();
  end
  require(env.stat_cross_release, 4, "WriteBack or Evict crossing a snoop");
endtask

// DR-04: CleanUnique and ReadShared racing the eviction of a clean shared line
task automatic test_dr04();
  bank_op op;
  env.cu_cross_pct = 100;
  cfg.r_err_pct = 0;
  for (int round = 0; round < 8; round++) begin
    int set = round % SETS;
    line_t la = fresh_line(set);
    cfg.cross_pct = 0;
    issue(0, CL2_REQ_READ_SHARED, la, op);
    wait_done(op);
    issue(1, CL2_REQ_READ_SHARED, la, op);
    wait_done(op);
    wait_quiet();
    if (env.agents[0].at(la).state != MESI_S || env.agents[1].at(la).state != MESI_S)
      finish_fail($sformatf("set-up: %h not shared by cores 0 and 1", la));

    // evict it with misses of cores 3..7, the sharers upgrading as the snoops arrive
    cfg.cross_pct = 100;
    env.race_reader = 2;
    for (int i = 0; i < 20; i++) issue(3 + i % 5, CL2_REQ_READ_UNIQUE, fresh_line(set), op);
    wait_quiet();
    env.race_reader = -1;
    cfg.cross_pct = 0;
    drop_all();
  end
  require(env.stat_cross_upgrade, 4, "CleanUnique crossing a SnpInvalidate");
  require(env.stat_upgrade_data, 1, "CleanUnique answered with DataUnique");
endtask

// DR-08: partition mask written through zero while misses wait on a pinned set
task automatic test_dr08();
  bank_op first;
  bank_op op;
  bank_op waiters[$];
  bit [15:0] masks[3] = '{16'h0001, 16'h0002, 16'h8000};
  cfg.r_lat_min = 5;
  cfg.r_lat_max = 20;
  for (int round = 0; round < 3; round++) begin
    int set = round % SETS;
    line_t la = fresh_line(set);
    waiters.delete();
    set_masks(masks[round]);
    env.hold_line[la] = 1;
    issue(0, CL2_REQ_READ_UNIQUE, la, first);
    wait_ar(first);
    for (int c = 1; c < CL2_NCORE; c++) begin
      issue(c, CL2_REQ_READ_UNIQUE, fresh_line(set), op);
      waiters.push_back(op);
    end
    step(400);
    expect_waiting(waiters, "the only way its mask allows was pinned");

    // through zero, then to another single way
    set_masks(16'h0000);
    if (round == 2) set_masks(16'h0004);
    wait_all(waiters, 2000, "the mask write");
    if (first.responded) finish_fail("held fill answered");
    env.hold_line.delete(la);
    wait_done(first);
    drop_all();
  end
  set_masks(0);
endtask

// Fill error releasing the pin that waiters need
task automatic test_pin_release_err();
  bank_op first;
  bank_op op;
  bank_op waiters[$];
  set_masks(16'h0001);
  for (int round = 0; round < 4; round++) begin
    int set = round % SETS;
    line_t la = fresh_line(set);
    waiters.delete();
    env.hold_line[la] = 1;
    env.force_err[la] = (round % 2 == 0) ? 2'b10 : 2'b11;
    issue(0, CL2_REQ_READ_UNIQUE, la, first);
    wait_ar(first);
    for (int c = 1; c < 4; c++) begin
      issue(c, CL2_REQ_READ_SHARED, fresh_line(set), op);
      waiters.push_back(op);
    end
    step(200);
    expect_waiting(waiters, "the only allowed way was pinned");
    env.hold_line.delete(la);
    wait_done(first);
    if (first.rsp_status != CL2_STATUS_BUS_ERR) finish_fail($sformatf("failed fill of %h answered status %0d", la,
                                                                      first.rsp_status));
    wait_all(waiters, cfg.progress_limit, "the failed fill");
    drop_all();
  end
  set_masks(0);
endtask

// Request hitting a way chosen as victim by the miss just ahead
task automatic test_victim_hit();
  bank_op op;
  for (int round = 0; round < 12; round++) begin
    int set = round % SETS;
    line_t resident[$];
    for (int i = 0; i < 16; i++) begin
      line_t la = fresh_line(set);
      resident.push_back(la);
      issue(i % CL2_NCORE, CL2_REQ_READ_SHARED, la, op);
    end
    wait_quiet();
    // half of the lines stay in an L1, half only in the L2
    foreach (resident[i]) if (i % 2 == 0) void'(env.release_line(i % CL2_NCORE, resident[i]));
    wait_quiet();
    step(20);
    issue(0, CL2_REQ_READ_UNIQUE, fresh_line(set), op);
    resident.shuffle();
    for (int i = 0; i < 14; i++) begin
      int core = 1 + i % 7;
      if (env.agents[core].at(resident[i]).state == MESI_I)
        void'(env.request(core, (i % 2) ? CL2_REQ_READ_UNIQUE : CL2_REQ_READ_SHARED, resident[i], 1'(i)));
    end
    wait_quiet();
    drop_all();
  end
endtask

// Request one or more read windows behind a miss whose victim is its line.
// The victim has no L1 copy, so its entry retires at once and only the way
// reservation of the miss tells the request that its line is gone.
task automatic test_reserved_way();
  bank_op first;
  bank_op second;
  bank_op op;
  bank_op waiters[$];
  cfg.r_err_pct = 0;
  for (int c = 1; c <= 2; c++) env.pins.part_mask[c*16+:16] = 16'h0001;
  env.mask_write_request = 1;
  step(2);
  for (int round = 0; round < 16; round++) begin
    int set = round % SETS;
    int windows = round / 4;
    line_t lb = fresh_line(set);
    line_t la = fresh_line(set);
    issue(1, CL2_REQ_READ_UNIQUE, lb, op);
    wait_done(op);
    void'(env.release_line(1, lb));
    wait_quiet();
    step(10);

    env.hold_line[la] = 1;
    issue(1, CL2_REQ_READ_SHARED, la, first);
    step(2 * windows);
    issue(2, CL2_REQ_READ_UNIQUE, lb, second);
    wait_ar(first);
    step(300);
    waiters.delete();
    waiters.push_back(second);
    expect_waiting(waiters, "the only way its mask allows was reserved by a held miss");
    env.hold_line.delete(la);
    wait_done(first);
    wait_done(second);
    $display("RESERVED round %0d: second request P0 %0d cycles after the miss", round, second.t_p0 - first.t_p0);
    drop_all();
  end
  for (int c = 1; c <= 2; c++) env.pins.part_mask[c*16+:16] = 16'h0000;
  env.mask_write_request = 1;
  step(2);
endtask

// SECONDARY-MISS MERGING
// Read launches and ReadShared joins per line, seen at the bank boundary and
// at P4.
int ar_count  [line_t];
int join_count[line_t];
int take_count[line_t];

always @(posedge clk)
  if (rst_n) begin
    if (bank_ar_valid && axm_ar_ready) ar_count[bank_ar_line]++;
    if (dut.pipe_p4_join) join_count[dut.pipe_p4_line]++;
    if (dut.pipe_p4_take) take_count[dut.pipe_p4_line]++;
  end

// ReadShared misses of several cores held before the fill, optionally with a
// ReadUnique behind them and an error on the fill.
task automatic merge_round(int set, int readers, bit unique_after, bit [1:0] err);
  line_t la = fresh_line(set);
  bank_op op;
  bank_op readers_ops[$];
  bank_op ru;
  env.hold_line[la] = 1;
  if (err != 0) env.force_err[la] = err;
  for (int c = 0; c < readers; c++) begin
    issue(c, CL2_REQ_READ_SHARED, la, op);
    readers_ops.push_back(op);
  end
  if (unique_after) issue(readers, CL2_REQ_READ_UNIQUE, la, ru);
  foreach (readers_ops[i]) while (readers_ops[i].t_p0 < 0) step();
  if (unique_after) while (ru.t_p0 < 0) step();
  step(100);
  expect_waiting(readers_ops, "the fill is held");
  env.hold_line.delete(la);
  wait_all(readers_ops, cfg.progress_limit, "the fill was released");
  if (unique_after) wait_done(ru);

  // a ReadUnique behind a failed fill reads memory again
  if (ar_count[la] != ((unique_after && err != 0) ? 2 : 1))
    finish_fail($sformatf("%h: %0d ARs for %0d merged readers", la, ar_count[la], readers));
  if (join_count[la] != readers - 1)
    finish_fail($sformatf("%h: %0d joins for %0d readers", la, join_count[la], readers));
  foreach (readers_ops[i]) begin
    bit [2:0] want = (readers > 1) ? CL2_RSP_DATA_SHARED : CL2_RSP_DATA_UNIQUE;
    bit [1:0] status = (err != 0) ? CL2_STATUS_BUS_ERR : CL2_STATUS_OKAY;
    string got = cl2_ref_model::rsp_name(readers_ops[i].rsp_opcode);
    string wanted = cl2_ref_model::rsp_name(want);
    int core = readers_ops[i].core;
    if (readers_ops[i].rsp_status != status)
      finish_fail($sformatf("core %0d %h: status %0d, %0d expected", core, la, readers_ops[i].rsp_status, status));
    if (err == 0 && readers_ops[i].rsp_opcode != want)
      finish_fail($sformatf("core %0d %h: %s, %s expected", core, la, got, wanted));
  end
  if (unique_after && ru.rsp_opcode != CL2_RSP_DATA_UNIQUE) begin
    string got = cl2_ref_model::rsp_name(ru.rsp_opcode);
    finish_fail($sformatf("core %0d %h: ReadUnique behind merged readers answered %s", ru.core, la, got));
  end
  begin
    string behind = unique_after ? " + ReadUnique" : "";
    $display("MERGE %0d readers%s err %b: %0d AR, %0d joins, %s", readers, behind, err, ar_count[la], join_count[la],
             cl2_ref_model::rsp_name(readers_ops[0].rsp_opcode));
  end
  drop_all();
endtask

task automatic test_merge();
  cfg.r_err_pct = 0;
  cfg.store_on_grant_pct = 100;
  for (int round = 0; round < 4; round++) begin
    merge_round(round % SETS, 1, 0, 2'b00);
    merge_round(round % SETS, 2, 0, 2'b00);
    merge_round(round % SETS, 2, 1, 2'b00);
    merge_round(round % SETS, CL2_NCORE, 0, 2'b00);
  end
endtask

task automatic test_merge_err();
  cfg.r_err_pct = 0;
  for (int round = 0; round < 4; round++) begin
    merge_round(round % SETS, 3, 0, 2'b01);
    merge_round(round % SETS, CL2_NCORE, 0, 2'b10);
    merge_round(round % SETS, 2, 1, 2'b11);
  end
  require(env.stat_bus_err, 4 * (3 + CL2_NCORE + 2), "BUS_ERR to a merged reader");
endtask

// A second ReadShared swept across the first grant of a miss. One whose P4
// comes after the first data beat has left the bank must chain.
task automatic test_merge_window();
  int joined = 0;
  int chained_after = 0;
  int offsets[$];
  cfg.r_gap_pct = 0;
  cfg.r_err_pct = 0;
  cfg.ar_ready_pct = 100;
  cfg.rsp_delay_max = 0;
  cfg.ack_delay_max = 2;
  cfg.store_on_grant_pct = 100;
  env.fixed_latency = 12;
  for (int rep = 0; rep < 4; rep++)
    for (int k = -8; k <= 6; k++) begin
      line_t la = fresh_line((k + 8) % SETS);
      bank_op first, second;
      longint target;
      int offset;
      issue(0, CL2_REQ_READ_SHARED, la, first);
      wait_ar(first);
      target = first.t_ar + 13 + k;
      while (env.now < target - 2) step();
      issue(1 + rep, CL2_REQ_READ_SHARED, la, second);
      wait_done(first);
      wait_done(second);
      offset = int'(second.t_p0 + 4 - first.t_grant);
      offsets.push_back(offset);
      if (ar_count[la] != 1) finish_fail($sformatf("%h: %0d ARs", la, ar_count[la]));
      if (join_count[la] != 0) begin
        joined++;
        if (offset >= 0)
          finish_fail($sformatf("%h: ReadShared joined with its P4 %0d cycles after the first grant", la, offset));
        if (first.rsp_opcode != CL2_RSP_DATA_SHARED || second.rsp_opcode != CL2_RSP_DATA_SHARED) begin
          string got = {cl2_ref_model::rsp_name(first.rsp_opcode), " and ", cl2_ref_model::rsp_name(second.rsp_opcode)};
          finish_fail($sformatf("%h: merged fill answered %s", la, got));
        end
      end else begin
        if (first.rsp_opcode != CL2_RSP_DATA_UNIQUE) begin
          string got = cl2_ref_model::rsp_name(first.rsp_opcode);
          finish_fail($sformatf("%h: single-requester fill answered %s", la, got));
        end
        if (offset == 1) chained_after++;
      end
      drop_all();
    end
  $display("MERGE WINDOW second request P4 minus first grant:%s", list_text(offsets));
  require(joined, 4, "ReadShared joined before the first grant");
  require(chained_after, 1, "ReadShared chained one cycle after the first grant");
endtask

// DR-04: a miss on a line whose dirty victim entry has not started its write
// takes the entry's data. Writes are stalled on AW behind an older dirty
// victim, so the entry keeps its data. With a slow L1 the miss arrives while
// the back-invalidation is still open.
task automatic take_round(int set, bit l1_dirty, bit early);
  line_t x = fresh_line(set);
  line_t y = fresh_line(set);
  bank_op op;
  bank_op evictor;
  int ars;
  int takes;
  bit [15:0] masks[4] = '{16'h0001, 16'h0002, 16'h0001, 16'h0002};
  foreach (masks[c]) env.pins.part_mask[c*16+:16] = masks[c];
  env.mask_write_request = 1;
  step(2);

  issue(0, CL2_REQ_READ_UNIQUE, x, op);
  wait_done(op);
  env.store(0, x);
  issue(1, CL2_REQ_READ_UNIQUE, y, op);
  wait_done(op);
  env.store(1, y);
  void'(env.release_line(1, y));
  if (!l1_dirty) void'(env.release_line(0, x));
  wait_quiet();

  cfg.aw_ready_pct  = 0;
  cfg.snp_delay_max = early ? 150 : 5;
  issue(3, CL2_REQ_READ_SHARED, fresh_line(set), op);
  wait_done(op);
  issue(2, CL2_REQ_READ_SHARED, fresh_line(set), evictor);
  wait_done(evictor);
  step(early ? 10 : 200);

  ars   = ar_count[x];
  takes = take_count[x];
  issue(4, CL2_REQ_READ_SHARED, x, op);
  wait_done(op);
  if (ar_count[x] != ars) finish_fail($sformatf("%h: miss on a dirty victim entry read memory", x));
  if (take_count[x] != takes + 1) finish_fail($sformatf("%h: miss did not take the victim entry's data", x));
  if (op.rsp_status != CL2_STATUS_OKAY || op.rsp_opcode != CL2_RSP_DATA_UNIQUE) begin
    string got = cl2_ref_model::rsp_name(op.rsp_opcode);
    finish_fail($sformatf("%h: %s status %0d after taking victim data", x, got, op.rsp_status));
  end
  begin
    string where = l1_dirty ? "L1-dirty" : "L2-dirty";
    string when = early ? ", back-invalidation open" : "";
    $display("TAKE %s%s: answered %0d cycles after P0, no AR", where, when, op.t_grant - op.t_p0);
  end

  cfg.aw_ready_pct  = 100;
  cfg.snp_delay_max = 5;
  for (int c = 0; c < 4; c++) env.pins.part_mask[c*16+:16] = 16'h0000;
  env.mask_write_request = 1;
  step(2);
  wait_quiet();
  drop_all();
endtask

task automatic test_victim_take();
  cfg.r_err_pct = 0;
  cfg.cross_pct = 0;
  env.fixed_latency = 12;
  for (int round = 0; round < 6; round++) begin
    take_round(round % SETS, 0, 0);
    take_round(round % SETS, 1, 0);
    take_round(round % SETS, 1, 1);
  end
endtask

// Reset in the middle of traffic, then traffic again
task automatic test_reset_mid();
  bank_op op;
  cfg.ops = 6000;
  env.generating = 1;
  step($urandom_range(4000, 2000));
  env.generating = 0;
  @(posedge clk);
  #1 rst_n = 0;
  step(3);
  env.reset();
  rst_n = 1;
  reset_release = cycle;
  issue(0, CL2_REQ_READ_SHARED, fresh_line(0), op);
  while (!bank_init_done) begin
    step();
    if (cycle - reset_release > SETS + 8) finish_fail("bank_init_done not set within SETS + 8 cycles of reset");
  end
  wait_done(op);
  $display("RESET request queued at release answered %0d cycles later", op.t_grant - reset_release);
  env.issued_ops = 0;
  cfg.ops = 2000;
  run_random();
endtask

// DATA ARRAY ERROR INJECTION
// Bits are flipped in the behavioural RAMs. The way of a line is found in
// the tag array, and way w of set s lives in sub-bank w/4 at row 4s+w%4.
// Data bit b of word k is bit 64k+b of the row.
function automatic int way_of(line_t la);
  logic [CL2_WAYS*(CL2_TAG_W+1)-1:0] row = dut.u_pipe.u_rows.u_tag_ram.mem[cl2_set_of(la)];
  for (int w = 0; w < CL2_WAYS; w++) begin
    logic [CL2_TAG_W:0] entry = row[w*(CL2_TAG_W+1)+:(CL2_TAG_W+1)];
    if (entry[CL2_TAG_W] && entry[CL2_TAG_W-1:0] == cl2_tag_of(la)) return w;
  end
  return -1;
endfunction

task automatic flip_data_bit(line_t la, int bit_index);
  int way = way_of(la);
  int row = int'(cl2_set_of(la)) * 4 + way % 4;
  if (way < 0) finish_fail($sformatf("%h is not in the tags, no bit to flip", la));
  case (way / 4)
    0: dut.u_data.g_subbank[0].u_ram.mem[row][bit_index] ^= 1'b1;
    1: dut.u_data.g_subbank[1].u_ram.mem[row][bit_index] ^= 1'b1;
    2: dut.u_data.g_subbank[2].u_ram.mem[row][bit_index] ^= 1'b1;
    default: dut.u_data.g_subbank[3].u_ram.mem[row][bit_index] ^= 1'b1;
  endcase
endtask

// A line is written into the RAM a cycle after its tag, so the flips wait
// for the install to settle.
task automatic settle_line(line_t la);
  longint start = cycle;
  while (way_of(la) < 0) begin
    step();
    if (cycle - start > 2000) finish_fail($sformatf("%h never installed", la));
  end
  step(3);
endtask

// One bit of a word gives a corrected error.
task automatic inject_single(line_t la, int word);
  settle_line(la);
  env.ecc_allow[la] = 1;
  flip_data_bit(la, word * 64 + $urandom_range(63, 0));
endtask

// Two bits of one word give an uncorrectable error. The L2 copy now holds
// the flipped word, and a dirty line is written to memory that way.
task automatic inject_double(line_t la, int word, bit dirty);
  int first = $urandom_range(63, 0);
  int second = (first + $urandom_range(63, 1)) % 64;
  settle_line(la);
  env.ecc_allow[la] = 1;
  env.model.poisoned[la] = 1;
  flip_data_bit(la, word * 64 + first);
  flip_data_bit(la, word * 64 + second);
  if (dirty) begin
    cl2_line_record record = env.model.line(la);
    record.latest[word*64+first] ^= 1'b1;
    record.latest[word*64+second] ^= 1'b1;
  end
endtask

function automatic int ecc_count(line_t la, int kind);
  return env.ecc_events.exists(la) ? env.ecc_events[la][kind] : 0;
endfunction

// Lines of the set are read and dropped until la has left the tags.
task automatic evict_line(line_t la);
  int fills = 0;
  bank_op op;
  while (way_of(la) >= 0) begin
    issue(7, CL2_REQ_READ_SHARED, fresh_line(int'(cl2_set_of(la))), op);
    wait_done(op);
    drop_all();
    if (++fills > 64) finish_fail($sformatf("%h still cached after %0d fills of its set", la, fills));
  end
  wait_quiet();
endtask

// VICTIM RAM ERROR INJECTION
// Entry e of the victim buffer is row e of the array-copy and the L1-copy
// RAM, each laid out as a data-array row. The L1 copy holds the current data
// once an L1 has returned data for the entry.
function automatic int victim_entry(line_t la);
  for (int e = 0; e < CL2_VICTIMS; e++) if (dut.u_victim.valid_q[e] && dut.u_victim.line_q[e] == la) return e;
  return -1;
endfunction

// Code position p of a word is data bit p below 64 and check bit p-64 above.
task automatic flip_victim_word(int entry, int word, int positions[$]);
  bit l1_copy = dut.u_victim.newer_q[entry];
  foreach (positions[i]) begin
    int index = positions[i] < 64 ? 64 * word + positions[i] : CL2_LINE_W + 8 * word + positions[i] - 64;
    if (l1_copy) dut.u_victim.u_l1_copy.mem[entry][index] ^= 1'b1;
    else dut.u_victim.u_array_copy.mem[entry][index] ^= 1'b1;
  end
endtask

// A dirty line waits in a victim entry while AW is held off, one or two
// code positions of one word are flipped in the RAM that holds its data, and
// the line is then written. One flip is corrected, so memory gets the line
// as stored. Two flips are written as read, and the reference line takes
// the flipped data bits. Either is one event on the victim RAM port with the
// word's syndrome from the reference code, and none on the data-array port.
task automatic victim_ram_round(int set, bit l1_dirty, int flips);
  line_t x = fresh_line(set);
  bank_op op;
  int word = $urandom_range(WORDS - 1, 0);
  int positions[$];
  int entry;
  bit [7:0] syndrome = '0;
  cl2_line_record record;
  string where = l1_dirty ? "L1 copy" : "array copy";
  positions.push_back($urandom_range(71, 0));
  if (flips == 2) positions.push_back((positions[0] + $urandom_range(71, 1)) % 72);

  for (int c = 0; c < 4; c++) env.pins.part_mask[c*16+:16] = 16'h0001;
  env.mask_write_request = 1;
  step(2);
  issue(0, CL2_REQ_READ_UNIQUE, x, op);
  wait_done(op);
  env.store(0, x);
  if (!l1_dirty) void'(env.release_line(0, x));
  wait_quiet();

  cfg.aw_ready_pct  = 0;
  cfg.snp_delay_max = 5;
  issue(2, CL2_REQ_READ_SHARED, fresh_line(set), op);
  wait_done(op);
  step(200);
  entry = victim_entry(x);
  if (entry < 0 || !dut.u_victim.data_v_q[entry])
    finish_fail($sformatf("%h: no victim entry with data after its eviction", x));
  if (dut.u_victim.newer_q[entry] != l1_dirty) finish_fail($sformatf("%h: data not in the %s RAM", x, where));

  env.ecc_allow[x] = 1;
  flip_victim_word(entry, word, positions);
  foreach (positions[i]) syndrome ^= secded_ref_pkg::column[positions[i]];
  record = env.model.line(x);
  if (flips == 2) foreach (positions[i]) if (positions[i] < 64) record.latest[word*64+positions[i]] ^= 1'b1;

  cfg.aw_ready_pct = 100;
  for (int c = 0; c < 4; c++) env.pins.part_mask[c*16+:16] = 16'h0000;
  env.mask_write_request = 1;
  step(2);
  wait_quiet();
  step(8);

  if (!env.victim_ram_events.exists(x))
    finish_fail($sformatf("%h: %0d flips in the %s RAM not reported", x, flips, where));
  if (env.victim_ram_events[x][0] != (flips == 1) || env.victim_ram_events[x][1] != (flips == 2))
    finish_fail($sformatf("%h: %0d corrected and %0d uncorrectable events for %0d flips in the %s RAM", x,
                          env.victim_ram_events[x][0], env.victim_ram_events[x][1], flips, where));
  if (env.victim_ram_syndrome[x] != syndrome)
    finish_fail($sformatf("%h: syndrome %h reported, %h expected", x, env.victim_ram_syndrome[x], syndrome));
  if (env.ecc_events.exists(x)) finish_fail($sformatf("%h: victim RAM error reported as a data-array read", x));
  $display("VICTIM RAM %s, %0d flips in word %0d at %p, syndrome %h", where, flips, word, positions, syndrome);
  drop_all();
endtask

task automatic test_victim_ram_ecc();
  string problem = secded_ref_pkg::build();
  if (problem != "") finish_fail({"SECDED reference: ", problem});
  cfg.r_err_pct = 0;
  cfg.cross_pct = 0;
  cfg.store_on_grant_pct = 0;
  for (int round = 0; round < 8; round++) victim_ram_round(round % SETS, round % 2, round % 4 < 2 ? 2 : 1);
endtask

// Syndrome of the last uncorrectable data-array event of each line
bit [7:0] array_uncorr_syndrome[line_t];

always @(posedge clk)
  if (rst_n && bank_err_valid[0] && bank_err_type[2:0] == CL2_ERR_ECC_UNCORR)
    array_uncorr_syndrome[line_t'(bank_err_line[37:0])] = bank_err_syndrome[7:0];

// A miss takes a dirty victim entry's data while two code positions of one
// word are flipped in the RAM that holds it. The victim RAM read logs the
// uncorrectable error with the word's syndrome, and the line is installed
// with the word poisoned, so the miss and every later read are answered
// ECC_ERR and log an uncorrectable data-array error with syndrome 03h. The
// eviction then writes the word to memory as read and logs the error again.
task automatic victim_take_ecc_round(int set, bit l1_dirty);
  line_t x = fresh_line(set);
  line_t y = fresh_line(set);
  bank_op op;
  bank_op evictor;
  int word = $urandom_range(WORDS - 1, 0);
  int positions[$];
  int entry;
  int ars;
  int takes;
  bit [7:0] syndrome = '0;
  cl2_line_record record;
  bit [15:0] masks[4] = '{16'h0001, 16'h0002, 16'h0001, 16'h0002};
  string where = l1_dirty ? "L1 copy" : "array copy";
  positions.push_back($urandom_range(71, 0));
  positions.push_back((positions[0] + $urandom_range(71, 1)) % 72);
  foreach (positions[i]) syndrome ^= secded_ref_pkg::column[positions[i]];

  // x dirty in way 0, y in way 1, both evicted with AW held, y first
  foreach (masks[c]) env.pins.part_mask[c*16+:16] = masks[c];
  env.mask_write_request = 1;
  step(2);
  issue(0, CL2_REQ_READ_UNIQUE, x, op);
  wait_done(op);
  env.store(0, x);
  issue(1, CL2_REQ_READ_UNIQUE, y, op);
  wait_done(op);
  env.store(1, y);
  void'(env.release_line(1, y));
  if (!l1_dirty) void'(env.release_line(0, x));
  wait_quiet();

  cfg.aw_ready_pct  = 0;
  cfg.snp_delay_max = 5;
  issue(3, CL2_REQ_READ_SHARED, fresh_line(set), op);
  wait_done(op);
  issue(2, CL2_REQ_READ_SHARED, fresh_line(set), evictor);
  wait_done(evictor);
  step(200);
  entry = victim_entry(x);
  if (entry < 0 || !dut.u_victim.data_v_q[entry] || dut.u_victim.writing_q[entry])
    finish_fail($sformatf("%h: no victim entry with data waiting for its write", x));
  if (dut.u_victim.newer_q[entry] != l1_dirty) finish_fail($sformatf("%h: data not in the %s RAM", x, where));

  env.ecc_allow[x] = 1;
  env.model.poisoned[x] = 1;
  flip_victim_word(entry, word, positions);
  record = env.model.line(x);
  foreach (positions[i]) if (positions[i] < 64) record.latest[word*64+positions[i]] ^= 1'b1;

  // the miss takes the entry and is answered ECC_ERR
  ars   = ar_count[x];
  takes = take_count[x];
  issue(4, CL2_REQ_READ_SHARED, x, op);
  wait_done(op);
  step(8);
  if (ar_count[x] != ars) finish_fail($sformatf("%h: miss on a dirty victim entry read memory", x));
  if (take_count[x] != takes + 1) finish_fail($sformatf("%h: miss did not take the victim entry's data", x));
  expect_status(op, CL2_STATUS_ECC_ERR, "miss taking a victim entry with an uncorrectable word");
  if (!env.victim_ram_events.exists(x) || env.victim_ram_events[x][0] != 0 || env.victim_ram_events[x][1] != 1)
    finish_fail($sformatf("%h: victim RAM read not logged as one uncorrectable error", x));
  if (env.victim_ram_syndrome[x] != syndrome)
    finish_fail($sformatf("%h: victim RAM syndrome %h, %h expected", x, env.victim_ram_syndrome[x], syndrome));
  if (ecc_count(x, 0) != 0 || ecc_count(x, 1) != 1 || array_uncorr_syndrome[x] != 8'h03)
    finish_fail($sformatf("%h: %0d corrected and %0d uncorrectable array events, syndrome %h, after the take", x,
                          ecc_count(x, 0), ecc_count(x, 1), array_uncorr_syndrome[x]));

  // every later read finds the word poisoned
  cfg.aw_ready_pct = 100;
  for (int c = 0; c < 4; c++) env.pins.part_mask[c*16+:16] = 16'h0000;
  env.mask_write_request = 1;
  step(2);
  wait_quiet();
  issue(5, CL2_REQ_READ_UNIQUE, x, op);
  wait_done(op);
  step(8);
  expect_status(op, CL2_STATUS_ECC_ERR, "read of a line installed with a poisoned word");
  if (ecc_count(x, 1) != 2 || array_uncorr_syndrome[x] != 8'h03)
    finish_fail($sformatf("%h: %0d uncorrectable array events, syndrome %h, after a second read", x,
                          ecc_count(x, 1), array_uncorr_syndrome[x]));

  // the eviction writes the word as read and logs it once more
  drop_all();
  evict_line(x);
  if (ecc_count(x, 1) != 3) finish_fail($sformatf("%h: eviction of a poisoned dirty line not logged", x));
  if (env.model.memory[x] != record.latest) finish_fail($sformatf("%h: memory does not hold the line as read", x));
  env.model.poisoned.delete(x);
  issue(6, CL2_REQ_READ_SHARED, x, op);
  wait_done(op);
  expect_status(op, CL2_STATUS_OKAY, "refill of a line written as read");
  drop_all();
  $display("VICTIM TAKE %s, flips in word %0d at %p, victim RAM syndrome %h, array syndrome %h", where, word,
           positions, syndrome, array_uncorr_syndrome[x]);
endtask

task automatic test_victim_take_ecc();
  string problem = secded_ref_pkg::build();
  if (problem != "") finish_fail({"SECDED reference: ", problem});
  cfg.r_err_pct = 0;
  cfg.cross_pct = 0;
  cfg.store_on_grant_pct = 0;
  env.fixed_latency = 12;
  for (int round = 0; round < 6; round++) victim_take_ecc_round(round % SETS, round % 2);
endtask

task automatic expect_status(bank_op op, bit [1:0] status, string what);
  if (op.rsp_status != status)
    finish_fail($sformatf("%s: core %0d %h answered status %0d, %0d expected", what, op.core, op.line,
                          op.rsp_status, status));
endtask

// Corrected errors on hits, uncorrectable errors on clean and dirty victims
task automatic test_ecc();
  bank_op op;
  cfg.r_err_pct = 0;
  cfg.store_on_grant_pct = 0;
  for (int round = 0; round < 4; round++) begin
    int set = round % SETS;
    line_t la = fresh_line(set);
    line_t lb = fresh_line(set);
    int word = $urandom_range(7, 0);

    // hit on a line with a corrected word, logged at every read
    issue(0, CL2_REQ_READ_UNIQUE, la, op);
    wait_done(op);
    drop_all();
    inject_single(la, word);
    for (int k = 1; k <= 2; k++) begin
      issue(k, CL2_REQ_READ_SHARED, la, op);
      wait_done(op);
      step(4);
      expect_status(op, CL2_STATUS_OKAY, "read of a corrected line");
      if (ecc_count(la, 0) != k || ecc_count(la, 1) != 0)
        finish_fail($sformatf("%h: %0d corrected and %0d uncorrectable events after %0d corrected reads", la,
                              ecc_count(la, 0), ecc_count(la, 1), k));
      // dropped clean, because snoop data would rewrite the line
      drop_all();
    end

    // the clean line with a bad word is dropped at its eviction
    inject_double(la, (word + $urandom_range(7, 1)) % 8, 0);
    evict_line(la);
    if (ecc_count(la, 1) != 1) finish_fail($sformatf("%h: clean victim with an uncorrectable word not logged", la));
    if (ecc_count(la, 2) != 0) finish_fail($sformatf("%h: ECC event with a zero syndrome", la));
    env.model.poisoned.delete(la);
    issue(3, CL2_REQ_READ_SHARED, la, op);
    wait_done(op);
    expect_status(op, CL2_STATUS_OKAY, "refill after a dropped clean victim");
    drop_all();

    // a dirty line with a bad word is written to memory as read
    issue(4, CL2_REQ_READ_UNIQUE, lb, op);
    wait_done(op);
    env.store(4, lb);
    drop_all();
    inject_double(lb, $urandom_range(7, 0), 1);
    evict_line(lb);
    if (ecc_count(lb, 1) != 1) finish_fail($sformatf("%h: dirty victim with an uncorrectable word not logged", lb));
    env.model.poisoned.delete(lb);
    issue(5, CL2_REQ_READ_SHARED, lb, op);
    wait_done(op);
    expect_status(op, CL2_STATUS_OKAY, "refill of a victim written as read");
    drop_all();
  end
  $display("ECC events checked on %0d lines", env.ecc_events.num());
endtask

// A read hit on an uncorrectable line is answered ECC_ERR and leaves the
// requester out of the directory, so the line's later eviction snoops no
// one.
// A request on the line close behind a grant whose read turns out
// uncorrectable, and a snooped hit answered from line buffer B with an
// uncorrectable word. Neither requester may be snooped later.
task automatic test_ecc_uncorr_race();
  bank_op op;
  bank_op late;
  int held_before = ecc_hold_count;
  cfg.r_err_pct = 0;
  cfg.store_on_grant_pct = 0;
  cfg.e_data_pct = 0;
  for (int round = 0; round < 12; round++) begin
    line_t la = fresh_line(round % SETS);
    issue(0, CL2_REQ_READ_UNIQUE, la, op);
    wait_done(op);
    drop_all();
    inject_double(la, $urandom_range(7, 0), 0);
    issue(2, (round % 2) ? CL2_REQ_READ_SHARED : CL2_REQ_READ_UNIQUE, la, op);
    step(round % 6);
    issue(3, (round % 3 == 0) ? CL2_REQ_READ_UNIQUE : CL2_REQ_READ_SHARED, la, late);
    wait_done(op);
    wait_done(late);
    step(4);
    expect_status(op, CL2_STATUS_ECC_ERR, "read of an uncorrectable line");
    expect_status(late, CL2_STATUS_ECC_ERR, "read close behind an uncorrectable grant");
    issue(4, CL2_REQ_READ_UNIQUE, la, op);
    wait_done(op);
    expect_status(op, CL2_STATUS_ECC_ERR, "third read of an uncorrectable line");
    drop_all();
    evict_line(la);
    env.model.poisoned.delete(la);
  end
  require(ecc_hold_count - held_before, 4, "request replayed behind a grant waiting for its ECC result");
  for (int round = 0; round < 4; round++) begin
    line_t la = fresh_line(round % SETS);
    int lb_before = lb_answer_count;
    issue(0, CL2_REQ_READ_UNIQUE, la, op);
    wait_done(op);
    inject_double(la, $urandom_range(7, 0), 0);
    issue(5, CL2_REQ_READ_SHARED, la, op);
    wait_done(op);
    step(4);
    expect_status(op, CL2_STATUS_ECC_ERR, "snooped hit on an uncorrectable line");
    require(lb_answer_count - lb_before, 1, "snooped hit answered from line buffer B");
    issue(6, CL2_REQ_READ_UNIQUE, la, op);
    wait_done(op);
    drop_all();
    evict_line(la);
    env.model.poisoned.delete(la);
  end
endtask

task automatic test_ecc_uncorr_hit();
  bank_op op;
  cfg.r_err_pct = 0;
  // the injected line must stay clean, since its model copy is not flipped
  cfg.store_on_grant_pct = 0;
  for (int round = 0; round < 4; round++) begin
    line_t la = fresh_line(round % SETS);
    issue(0, CL2_REQ_READ_UNIQUE, la, op);
    wait_done(op);
    drop_all();
    inject_double(la, $urandom_range(7, 0), 0);
    issue(2, CL2_REQ_READ_UNIQUE, la, op);
    wait_done(op);
    step(4);
    expect_status(op, CL2_STATUS_ECC_ERR, "read of an uncorrectable line");
    if (ecc_count(la, 1) != 1) finish_fail($sformatf("%h: uncorrectable read not logged once", la));
    issue(3, CL2_REQ_READ_SHARED, la, op);
    wait_done(op);
    expect_status(op, CL2_STATUS_ECC_ERR, "second read of an uncorrectable line");
    drop_all();
    evict_line(la);
    env.model.poisoned.delete(la);
  end
endtask

// FAR ATOMICS
// An AMO from a core on a line in a chosen state. Holders: 0 none, 1 other
// core owner, 2 requester owner, 3 sharers including the requester, 4 absent.
task automatic amo_on_state(int core, int holders, bit dirty, output bank_op amo);
  int other = (core + 1 + $urandom_range(5, 0)) % CL2_NCORE;
  line_t la = fresh_line($urandom_range(SETS - 1, 0));
  bank_op op;
  case (holders)
    1, 2: begin
      int owner = (holders == 1) ? other : core;
      issue(owner, CL2_REQ_READ_UNIQUE, la, op);
      wait_done(op);
      if (dirty) env.store(owner, la);
    end
    3: begin
      issue(core, CL2_REQ_READ_SHARED, la, op);
      wait_done(op);
      issue(other, CL2_REQ_READ_SHARED, la, op);
      wait_done(op);
    end
    0: begin
      issue(other, CL2_REQ_READ_UNIQUE, la, op);
      wait_done(op);
      if (dirty) env.store(other, la);
      void'(env.release_line(other, la));
      wait_quiet();
    end
    default: ;
  endcase
  issue(core, CL2_REQ_AMO, la, amo);
  wait_done(amo);
  if (amo.rsp_status != CL2_STATUS_OKAY)
    finish_fail($sformatf("AMO on %h with holders %0d answered status %0d", la, holders, amo.rsp_status));
endtask

task automatic test_amo_ops();
  bank_op op;
  int count[9][2];
  cfg.r_err_pct = 0;
  cfg.cross_pct = 0;
  for (int i = 0; i < 360; i++) begin
    amo_on_state(i % CL2_NCORE, $urandom_range(4, 0), 1'($urandom_range(1, 0)), op);
    count[op.amo_op][op.amo_size]++;
    // a second AMO on the same line, which is now uncached and dirty
    issue((i + 3) % CL2_NCORE, CL2_REQ_AMO, op.line, op);
    wait_done(op);
    count[op.amo_op][op.amo_size]++;
    if (i % 16 == 15) drop_all();
  end
  foreach (count[o, z]) require(count[o][z], 5, $sformatf("AMO op %0d size %0d", o, z));
  require(env.stat_amo_ok, 700, "AMO executed");
endtask

// Holder cases one by one, every case several times
task automatic test_amo_states();
  bank_op op;
  cfg.r_err_pct = 0;
  cfg.cross_pct = 0;
  for (int holders = 0; holders <= 4; holders++)
    for (int dirty = 0; dirty < 2; dirty++)
      for (int k = 0; k < 8; k++) begin
        amo_on_state(k, holders, 1'(dirty), op);
        drop_all();
      end
endtask

// AMOs racing other requests and releases of the same line
task automatic test_amo_race();
  bank_op ops[$];
  bank_op op;
  int upgrades = 0;
  cfg.r_err_pct = 0;
  cfg.cross_pct = 30;
  for (int round = 0; round < 60; round++) begin
    line_t la = fresh_line(round % SETS);
    int owner = round % CL2_NCORE;
    int amo_core = (owner + 1) % CL2_NCORE;
    int reader = (owner + 2) % CL2_NCORE;
    int sharer = (owner + 3) % CL2_NCORE;
    ops.delete();
    case (round % 3)
      // owner writes the line back while the AMO arrives
      0: begin
        issue(owner, CL2_REQ_READ_UNIQUE, la, op);
        wait_done(op);
        env.store(owner, la);
        issue(amo_core, CL2_REQ_AMO, la, op);
        ops.push_back(op);
        void'(env.release_line(owner, la));
        issue(reader, CL2_REQ_READ_UNIQUE, la, op);
        ops.push_back(op);
      end
      // a sharer upgrades while the AMO arrives
      1: begin
        issue(sharer, CL2_REQ_READ_SHARED, la, op);
        wait_done(op);
        issue(reader, CL2_REQ_READ_SHARED, la, op);
        wait_done(op);
        issue(amo_core, CL2_REQ_AMO, la, op);
        ops.push_back(op);
        // the sharer may have lost its copy to a crossing already
        op = env.request(sharer, CL2_REQ_CLEAN_UNIQUE, la, 1'($urandom_range(1, 0)));
        if (op != null) begin
          ops.push_back(op);
          upgrades++;
        end
      end
      // ReadUnique and AMOs from several cores in one burst
      default: begin
        issue(reader, CL2_REQ_READ_UNIQUE, la, op);
        ops.push_back(op);
        issue(amo_core, CL2_REQ_AMO, la, op);
        ops.push_back(op);
        issue(owner, CL2_REQ_AMO, la, op);
        ops.push_back(op);
        issue(sharer, CL2_REQ_AMO, la, op);
        ops.push_back(op);
      end
    endcase
    wait_all(ops, 4000, "the race");
    foreach (ops[i])
      if (ops[i].opcode == CL2_REQ_AMO) expect_status(ops[i], CL2_STATUS_OKAY, "AMO in a race");
    drop_all();
  end
  require(env.stat_amo_ok, 100, "AMO executed in races");
  require(upgrades, 10, "CleanUnique racing an AMO");
endtask

// Fill errors, uncorrectable words, misaligned addresses and unknown
// operations under an AMO
task automatic test_amo_err();
  bank_op op;
  int fill_err = 0;
  cfg.r_err_pct = 0;
  cfg.cross_pct = 0;
  for (int round = 0; round < 24; round++) begin
    line_t la = fresh_line(round % SETS);
    int core = round % CL2_NCORE;
    int events;
    case (round % 4)
      0: begin
        env.force_err[la] = (round % 8 == 0) ? 2'b01 : 2'b10;
        issue(core, CL2_REQ_AMO, la, op);
        wait_done(op);
        expect_status(op, CL2_STATUS_BUS_ERR, "AMO whose fill failed");
        if (way_of(la) >= 0) finish_fail($sformatf("%h installed after a failed fill", la));
        fill_err++;
      end
      1: begin
        issue(core, CL2_REQ_READ_UNIQUE, la, op);
        wait_done(op);
        env.store(core, la);
        drop_all();
        inject_double(la, $urandom_range(7, 0), 1);
        events = ecc_count(la, 1);
        issue(core, CL2_REQ_AMO, la, op);
        wait_done(op);
        step(4);
        expect_status(op, CL2_STATUS_ECC_ERR, "AMO on an uncorrectable line");
        if (ecc_count(la, 1) != events + 1) finish_fail($sformatf("%h: AMO read not logged", la));
        evict_line(la);
        env.model.poisoned.delete(la);
      end
      2: begin
        issue(core, CL2_REQ_READ_SHARED, la, op);
        wait_done(op);
        drop_all();
        inject_single(la, $urandom_range(7, 0));
        issue(core, CL2_REQ_AMO, la, op);
        wait_done(op);
        step(4);
        expect_status(op, CL2_STATUS_OKAY, "AMO on a corrected line");
        events = ecc_count(la, 0);
        if (events != 1) finish_fail($sformatf("%h: corrected AMO read logged %0d times", la, events));
        // the AMO wrote fresh check bits
        issue((core + 1) % CL2_NCORE, CL2_REQ_READ_SHARED, la, op);
        wait_done(op);
        step(4);
        if (ecc_count(la, 0) != events) finish_fail($sformatf("%h: corrected word still there after the AMO", la));
      end
      default: begin
        int snoops;
        issue(core, CL2_REQ_READ_UNIQUE, la, op);
        wait_done(op);
        snoops = env.stat_snoops;
        issue((core + 1) % CL2_NCORE, CL2_REQ_AMO, la, op);
        if (round % 8 == 3) op.amo_offset[1:0] = 2'b10;
        else op.amo_op = 4'($urandom_range(15, 9));
        wait_done(op);
        if (env.stat_snoops != snoops) finish_fail($sformatf("%h: refused AMO sent a snoop", la));
      end
    endcase
    drop_all();
  end
  require(fill_err, 6, "AMO fill errors");
endtask

// MAINTENANCE
// One operation on the port, waited for until taken and, except for a
// scrub, until done.
task automatic maintain(bit [2:0] op, line_t la, int set, int way);
  int taken = env.mnt_taken;
  int done = env.mnt_done_count;
  longint start = cycle;
  env.pins.mnt_op = op;
  env.pins.mnt_line = la;
  env.pins.mnt_set = set;
  env.pins.mnt_way = 4'(way);
  env.pins.mnt_valid = 1;
  while (env.mnt_taken == taken) begin
    step();
    if (cycle - start > cfg.progress_limit) finish_fail($sformatf("maintenance op %0d never taken", op));
  end
  while (env.mnt_done_count == done) begin
    step();
    if (cycle - start > cfg.progress_limit) finish_fail($sformatf("maintenance op %0d on %h never done", op, la));
  end
endtask

function automatic bit memory_current(line_t la);
  return env.model.memory_value(la) == env.model.line(la).latest;
endfunction

// Line states before a maintenance operation: 0 dirty in the L2 only,
// 1 modified in an L1, 2 shared by two L1s, 3 clean and uncached, 4 absent.
task automatic prepare_line(line_t la, int kind);
  bank_op op;
  case (kind)
    0: begin
      issue(0, CL2_REQ_READ_UNIQUE, la, op);
      wait_done(op);
      env.store(0, la);
      void'(env.release_line(0, la));
    end
    1: begin
      issue(1, CL2_REQ_READ_UNIQUE, la, op);
      wait_done(op);
      env.store(1, la);
    end
    2: begin
      issue(2, CL2_REQ_READ_SHARED, la, op);
      wait_done(op);
      issue(3, CL2_REQ_READ_SHARED, la, op);
      wait_done(op);
    end
    3: begin
      issue(4, CL2_REQ_READ_SHARED, la, op);
      wait_done(op);
      void'(env.release_line(4, la));
    end
    default: ;
  endcase
  wait_quiet();
  // the fill may be forwarded before it is installed
  if (kind != 4)
    while (way_of(la) < 0) begin
      step();
      if (cycle > cfg.max_cycles / 2) finish_fail($sformatf("%h never installed", la));
    end
endtask

task automatic test_mnt_clean();
  cfg.r_err_pct = 0;
  cfg.cross_pct = 0;
  cfg.store_on_grant_pct = 0;
  for (int round = 0; round < 40; round++) begin
    int kind = round % 5;
    bit by_way = round % 10 >= 5;
    line_t la = fresh_line(round % SETS);
    int way;
    prepare_line(la, kind);
    way = way_of(la);
    env.model.cleaning[la] = 1;
    if (by_way && kind != 4) maintain(CL2_MOP_CLEAN_WAY, '0, int'(cl2_set_of(la)), way);
    else maintain(CL2_MOP_CLEAN_ADDR, la, 0, 0);
    wait_quiet();
    env.model.cleaning.delete(la);
    if (!memory_current(la)) finish_fail($sformatf("clean of %h (state %0d) left memory stale", la, kind));
    if (kind != 4 && way_of(la) != way) finish_fail($sformatf("clean of %h moved or dropped the line", la));
    if (env.model.owners(la) != 0) finish_fail($sformatf("clean of %h left an L1 owner", la));
    drop_all();
  end
endtask

task automatic test_mnt_clean_inv();
  cfg.r_err_pct = 0;
  cfg.cross_pct = 0;
  cfg.store_on_grant_pct = 0;
  for (int round = 0; round < 40; round++) begin
    int kind = round % 5;
    bit by_way = round % 10 >= 5;
    line_t la = fresh_line(round % SETS);
    prepare_line(la, kind);
    if (by_way && kind != 4) maintain(CL2_MOP_CLEAN_INV_WAY, '0, int'(cl2_set_of(la)), way_of(la));
    else maintain(CL2_MOP_CLEAN_INV_ADDR, la, 0, 0);
    if (env.model.holders(la) != 0) finish_fail($sformatf("clean and invalidate of %h left an L1 copy", la));
    if (way_of(la) >= 0) finish_fail($sformatf("clean and invalidate of %h left the line cached", la));
    wait_quiet();
    if (!memory_current(la)) finish_fail($sformatf("clean and invalidate of %h (state %0d) left memory stale", la, kind));
    drop_all();
  end
  // empty ways need no work
  for (int way = 0; way < CL2_WAYS; way++) maintain(CL2_MOP_CLEAN_INV_WAY, '0, 0, way);
  for (int way = 0; way < CL2_WAYS; way++) maintain(CL2_MOP_CLEAN_WAY, '0, 0, way);
endtask

// A cleaned line with an uncorrectable word is written as read and the
// operation ends with ECC_ERR. A clean line is only dropped.
task automatic test_mnt_ecc();
  cfg.r_err_pct = 0;
  cfg.cross_pct = 0;
  cfg.store_on_grant_pct = 0;
  for (int round = 0; round < 8; round++) begin
    int kind = round % 2 == 0 ? 0 : 3;
    bit inv = round % 4 >= 2;
    line_t la = fresh_line(round % SETS);
    prepare_line(la, kind);
    inject_double(la, $urandom_range(7, 0), kind == 0);
    env.model.cleaning[la] = !inv;
    if (inv) maintain(CL2_MOP_CLEAN_INV_ADDR, la, 0, 0);
    else maintain(CL2_MOP_CLEAN_ADDR, la, 0, 0);
    wait_quiet();
    env.model.cleaning.delete(la);
    if ((kind == 0 || inv) && env.mnt_last_status != CL2_STATUS_ECC_ERR)
      finish_fail($sformatf("maintenance of %h with an uncorrectable word ended with status %0d", la,
                            env.mnt_last_status));
    if (kind == 0 && !memory_current(la)) finish_fail($sformatf("%h not written as read", la));
    if (!inv) evict_line(la);
    env.model.poisoned.delete(la);
    drop_all();
  end
endtask

// Clean-and-invalidate operations on the lines of random traffic, by address
// and by way, with every op waited for.
task automatic test_mnt_traffic();
  int ops = 0;
  // a busy bank takes maintenance only in its slot, one cycle in 32
  cfg.ops = 12000;
  env.generating = 1;
  while (env.generating) begin
    line_t la = env.lines[$urandom_range(env.lines.size() - 1, 0)];
    if ($urandom_range(1, 0)) maintain(CL2_MOP_CLEAN_INV_ADDR, la, 0, 0);
    else maintain(CL2_MOP_CLEAN_INV_WAY, '0, $urandom_range(cfg.sets_used - 1, 0), $urandom_range(15, 0));
    ops++;
    step($urandom_range(8, 0));
  end
  $display("MAINTENANCE %0d operations during traffic", ops);
  require(ops, 100, "maintenance operations during traffic");
endtask

// The patrol scrubber repairs corrected words, logs uncorrectable ones at
// every pass and gives no bank_mnt_done.
task automatic test_scrub();
  line_t fixed[$];
  line_t bad[$];
  bank_op op;
  int passes;
  cfg.r_err_pct = 0;
  cfg.store_on_grant_pct = 0;
  for (int k = 0; k < 12; k++) begin
    line_t la = fresh_line(k % SETS);
    issue(k % CL2_NCORE, CL2_REQ_READ_UNIQUE, la, op);
    wait_done(op);
    if (k % 2 == 0) env.store(k % CL2_NCORE, la);
    void'(env.release_line(k % CL2_NCORE, la));
    wait_quiet();
    if (k % 3 == 2) begin
      inject_double(la, $urandom_range(7, 0), k % 2 == 0);
      bad.push_back(la);
    end else begin
      inject_single(la, $urandom_range(7, 0));
      fixed.push_back(la);
    end
  end
  env.pins.scrub_interval = 3;
  passes = env.scrub_passes;
  while (env.scrub_passes < passes + 3) begin
    step();
    if (cycle > cfg.max_cycles / 2) finish_fail("scrub passes not completed");
  end
  env.pins.scrub_interval = 0;
  step(20);
  foreach (fixed[i])
    if (ecc_count(fixed[i], 0) != 1 || ecc_count(fixed[i], 1) != 0)
      finish_fail($sformatf("%h: %0d corrected events over three scrub passes, one expected", fixed[i],
                            ecc_count(fixed[i], 0)));
  foreach (bad[i])
    if (ecc_count(bad[i], 1) < 3)
      finish_fail($sformatf("%h: uncorrectable word logged %0d times in three passes", bad[i], ecc_count(bad[i], 1)));
  if (env.mnt_done_count != 0) finish_fail("bank_mnt_done raised for a scrub");
  foreach (bad[i]) begin
    evict_line(bad[i]);
    env.model.poisoned.delete(bad[i]);
  end
  $display("SCRUB %0d passes, %0d lines repaired, %0d uncorrectable lines logged", env.scrub_passes, fixed.size(),
           bad.size());
endtask

// Scrubbing and sequencer operations share the port under traffic
task automatic test_scrub_traffic();
  int ops = 0;
  env.pins.scrub_interval = 2;
  cfg.ops = 3000;
  env.generating = 1;
  while (env.generating) begin
    maintain(CL2_MOP_CLEAN_INV_WAY, '0, $urandom_range(cfg.sets_used - 1, 0), $urandom_range(15, 0));
    ops++;
    step($urandom_range(60, 0));
  end
  env.pins.scrub_interval = 0;
  require(env.scrub_passes, 2, "scrub passes under traffic");
  if (env.mnt_done_count != env.mnt_taken) finish_fail("dones differ from the sequencer's operations taken");
endtask

// An operation offered before initialization waits for it
task automatic test_mnt_init();
  line_t la = fresh_line(0);
  rst_n = 0;
  step(3);
  env.reset();
  env.pins.mnt_op = CL2_MOP_CLEAN_INV_ADDR;
  env.pins.mnt_line = la;
  env.pins.mnt_valid = 1;
  rst_n = 1;
  while (env.mnt_taken == 0) begin
    step();
    if (!bank_init_done && env.mnt_taken != 0) finish_fail("maintenance taken before initialization");
    if (cycle > 100000) finish_fail("maintenance operation never taken after initialization");
  end
  while (env.mnt_done_count == 0) step();
  env.mnt_taken = 0;
  env.mnt_done_count = 0;
  run_random();
endtask

// END OF TEST
task automatic end_of_test();
  int core = 0;
  env.generating = 0;
  wait_quiet();
  drop_all();
  foreach (env.model.lines[la]) begin
    bank_op op;
    issue(core, CL2_REQ_READ_SHARED, la, op);
    core = (core + 1) % CL2_NCORE;
  end
  wait_quiet();
  env.final_checks();
  if (env.failed) finish_fail(env.fail_text);
  env.report();
  passed = 1;
  $finish(0);
endtask

task automatic run();
  build_pool();
  reset_bank(5);
  case (cfg.test)
    "smoke": test_smoke();
    "random": run_random();
    "amo_unsupp": begin
      cfg.amo_pct = 15;
      cfg.amo_bad_op_pct = 20;
      run_random();
    end
    "amo_random": begin
      cfg.amo_pct = 25;
      cfg.amo_bad_op_pct = 5;
      run_random();
      require(env.stat_amo_ok, 50, "AMO executed");
    end
    "amo_ops": test_amo_ops();
    "amo_states": test_amo_states();
    "amo_race": test_amo_race();
    "amo_err": test_amo_err();
    "ecc": test_ecc();
    "victim_ram_ecc": test_victim_ram_ecc();
    "victim_take_ecc": test_victim_take_ecc();
    "ecc_uncorr_hit": test_ecc_uncorr_hit();
    "ecc_uncorr_race": test_ecc_uncorr_race();
    "mnt_clean": test_mnt_clean();
    "mnt_clean_inv": test_mnt_clean_inv();
    "mnt_traffic": test_mnt_traffic();
    "mnt_init": test_mnt_init();
    "mnt_ecc": test_mnt_ecc();
    "scrub": test_scrub();
    "scrub_traffic": test_scrub_traffic();
    "hit_latency": test_hit_latency();
    "loaded_hit": test_loaded_hit();
    "snooped_hit": test_snooped_hit();
    "dr01": test_dr01();
    "merge": test_merge();
    "merge_err": test_merge_err();
    "merge_window": test_merge_window();
    "victim_take": test_victim_take();
    "dr02": test_dr02();
    "dr03_backinv": test_dr03_backinv();
    "dr03_mshr": test_dr03_mshr();
    "dr04": test_dr04();
    "dr08": test_dr08();
    "pinned_set": test_pinned_set();
    "pin_release_err": test_pin_release_err();
    "victim_hit": test_victim_hit();
    "reserved_way": test_reserved_way();
    "wb_cross_snoop": test_wb_cross_snoop();
    "cu_cross_backinv": test_cu_cross_backinv();
    "srsp_load": test_srsp_load();
    "merge_install": test_merge_install();
    "reset_mid": test_reset_mid();
    default: run_srsp_test(cfg.test);
  endcase
  end_of_test();
endtask

// In-reset output check, from the second cycle of reset on
always @(posedge clk) reset_cycles <= rst_n ? 0 : reset_cycles + 1;
