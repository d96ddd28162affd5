// SNOOP RESPONSES OUTSIDE THE L1 RULES
function automatic void expect_snoops(int earlier[CL2_NCORE], bit [CL2_NCORE-1:0] snooped, line_t la, string when);
  foreach (earlier[c]) begin
    int count = env.snoops_to[c] - earlier[c];
    if (count != int'(snooped[c]))
      finish_fail($sformatf("core %0d snooped %0d times for %h %s, %0d expected", c, count, la, when,
                            snooped[c]));
  end
endfunction

task automatic share_line(line_t la, int first, int second);
  bank_op op;
  issue(first, CL2_REQ_READ_SHARED, la, op);
  wait_done(op);
  issue(second, CL2_REQ_READ_SHARED, la, op);
  wait_done(op);
  wait_quiet();
  if (env.agents[first].at(la).state != MESI_S || env.agents[second].at(la).state != MESI_S)
    finish_fail($sformatf("set-up: %h not shared by cores %0d and %0d", la, first, second));
endtask

// Cores 0 and 1 share the line, or core 0 holds it in M.
task automatic hold_line(line_t la, bit dirty);
  bank_op op;
  if (dirty) begin
    issue(0, CL2_REQ_READ_UNIQUE, la, op);
    wait_done(op);
    env.store(0, la);
    wait_quiet();
    if (env.agents[0].at(la).state != MESI_M) finish_fail($sformatf("set-up: %h not in M at core 0", la));
  end else begin
    share_line(la, 0, 1);
  end
endtask

// Every holder answers the SnpInvalidate of a ReadUnique from core 2 with
// SnpRespS or SnpRespSData. Each holder leaves at its first answer, so it
// is snooped once, and a ReadShared from core 3 afterwards snoops core 2
// alone.
task automatic inval_shared_round(int set, bit dirty);
  bank_op op;
  bank_op ops[$];
  line_t la = fresh_line(set);
  int earlier[CL2_NCORE];
  bit [CL2_NCORE-1:0] holders = dirty ? 8'h01 : 8'h03;
  int answers = env.stat_inval_shared;
  hold_line(la, dirty);

  earlier = env.snoops_to;
  env.inval_shared_pct = 100;
  issue(2, CL2_REQ_READ_UNIQUE, la, op);
  ops.push_back(op);
  wait_all(ops, cfg.progress_limit, "the ReadUnique");
  wait_quiet();
  env.inval_shared_pct = 0;
  expect_snoops(earlier, holders, la, "by one ReadUnique");
  if (op.rsp_opcode != CL2_RSP_DATA_UNIQUE)
    finish_fail($sformatf("ReadUnique of %h answered with opcode %0d", la, op.rsp_opcode));
  if (env.stat_inval_shared - answers != $countones(holders))
    finish_fail($sformatf("%0d S answers to SnpInvalidate for %h, %0d expected", env.stat_inval_shared - answers,
                          la, $countones(holders)));

  earlier = env.snoops_to;
  issue(3, CL2_REQ_READ_SHARED, la, op);
  wait_done(op);
  wait_quiet();
  expect_snoops(earlier, 8'h04, la, "by the ReadShared after it");
  drop_all();
endtask

// A clean and invalidate by address takes no snoop forward, so the answers
// reach the tags through the directory write alone.
task automatic inval_shared_mnt_round(int set, bit dirty);
  line_t la = fresh_line(set);
  int earlier[CL2_NCORE];
  bit [CL2_NCORE-1:0] holders = dirty ? 8'h01 : 8'h03;
  hold_line(la, dirty);
  earlier = env.snoops_to;
  env.inval_shared_pct = 100;
  maintain(CL2_MOP_CLEAN_INV_ADDR, la, 0, 0);
  wait_quiet();
  env.inval_shared_pct = 0;
  expect_snoops(earlier, holders, la, "by one clean and invalidate");
  if (env.model.holders(la) != 0) finish_fail($sformatf("clean and invalidate of %h left an L1 copy", la));
  if (way_of(la) >= 0) finish_fail($sformatf("clean and invalidate of %h left the line cached", la));
  if (!memory_current(la)) finish_fail($sformatf("clean and invalidate of %h left memory stale", la));
  drop_all();
endtask

task automatic test_srsp_inval_shared();
  int cross_pct = cfg.cross_pct;
  int r_err_pct = cfg.r_err_pct;
  cfg.cross_pct = 0;
  cfg.r_err_pct = 0;
  for (int round = 0; round < 8; round++) inval_shared_round(round % SETS, round[0]);
  for (int round = 0; round < 8; round++) inval_shared_mnt_round(round % SETS, round[0]);

  // the same answers in random traffic
  env.inval_shared_pct = 50;
  cfg.cross_pct = cross_pct;
  cfg.r_err_pct = r_err_pct;
  run_random();
  require(env.stat_inval_shared, 40, "S answer to a SnpInvalidate");
endtask

// Core 0 sends a snoop response whose tag names an entry with no snoop
// outstanding to it: an idle MSHR, an idle victim entry or an index past the
// table. It is dropped, so cores 0 and 1 still share the line, and the array
// keeps its data.
task automatic stray_idle_round(int set, bit [2:0] opcode, bit [5:0] index);
  bank_op op;
  line_t la = fresh_line(set);
  int earlier[CL2_NCORE];
  share_line(la, 0, 1);
  while (!env.send_stray(0, opcode, la, {2'(BANK_ID), index})) step();
  wait_quiet();

  earlier = env.snoops_to;
  issue(2, CL2_REQ_READ_UNIQUE, la, op);
  wait_done(op);
  wait_quiet();
  expect_snoops(earlier, 8'h03, la, "by a ReadUnique after a stray response");
  drop_all();
endtask

// While a ReadUnique from core 2 snoops cores 0 and 1, core 3 sends a
// response with that snoop's tag. Its data must not reach the requester.
task automatic stray_live_round(int set, bit [2:0] opcode);
  bank_op op;
  line_t la = fresh_line(set);
  int earlier[CL2_NCORE];
  longint start;
  share_line(la, 0, 1);
  earlier = env.snoops_to;
  cfg.snp_delay_max = 60;
  issue(2, CL2_REQ_READ_UNIQUE, la, op);
  start = cycle;
  while (!env.agents[0].snp_full) begin
    step();
    if (cycle - start > cfg.progress_limit) finish_fail($sformatf("no snoop to core 0 for %h", la));
  end
  while (!env.send_stray(3, opcode, la, env.agents[0].snp_stag)) step();
  wait_done(op);
  wait_quiet();
  cfg.snp_delay_max = 5;
  expect_snoops(earlier, 8'h03, la, "by a ReadUnique crossed by a stray response");
  drop_all();
endtask

// Core 0 writes its line back across the SnpInvalidate of a ReadUnique from
// core 2, so its WbAck is held, and sends a stray response earlier its
// SnpRespI. The stray response gives back the response slot it took and
// leaves the WbAck held until the SnpRespI.
task automatic stray_held_round(int set);
  bank_op op;
  bank_op writeback;
  line_t la = fresh_line(set);
  longint start;
  int crossings = env.stat_cross_release;
  bit held;
  issue(0, CL2_REQ_READ_UNIQUE, la, op);
  wait_done(op);
  env.store(0, la);
  cfg.snp_delay_max = 60;
  cfg.cross_pct = 100;
  env.cu_cross_pct = 0;
  issue(2, CL2_REQ_READ_UNIQUE, la, op);
  start = cycle;
  while (!env.agents[0].snp_full) begin
    step();
    if (cycle - start > cfg.progress_limit) finish_fail($sformatf("no snoop to core 0 for %h", la));
  end
  cfg.cross_pct = 0;
  if (env.stat_cross_release != crossings + 1) finish_fail($sformatf("core 0 did not write %h back", la));
  writeback = env.agents[0].at(la).busy;
  while (!env.send_stray(0, CL2_SRSP_INV, la, {2'(BANK_ID), 6'd7})) step();
  while (env.agents[0].snp_full || env.agents[0].at(la).snoop_replies != 0) begin
    if (writeback.done) finish_fail($sformatf("WbAck of %h before the SnpRespI of core 0", la));
    held |= dut.u_pipe.u_srsp.wback_v_q[0];
    step();
  end
  require(int'(held), 1, "WbAck held across the stray response");
  wait_done(op);
  wait_quiet();
  cfg.snp_delay_max = 5;
  drop_all();
endtask

task automatic test_srsp_stray();
  cfg.cross_pct = 0;
  cfg.r_err_pct = 0;
  for (int round = 0; round < 12; round++) begin
    bit [2:0] opcode = (round % 4 < 2) ? CL2_SRSP_INV : CL2_SRSP_INV_DATA;
    bit [5:0] index = (round % 3 == 0) ? 6'd5 : (round % 3 == 1) ? 6'd33 : 6'h3C;
    stray_idle_round(round % SETS, opcode, index);
  end
  for (int round = 0; round < 4; round++)
    stray_live_round(round % SETS, round[0] ? CL2_SRSP_INV_DATA : CL2_SRSP_SHARED_DATA);
  for (int round = 0; round < 4; round++) stray_held_round(round % SETS);
endtask

// SNOOPS OVERTAKEN BY A WRITEBACK OR EVICT
// Snoops and SRSP messages as the bank's ports carry them, while a test watches
typedef struct packed {
  longint cycle;
  bit [2:0] core;
  bit [2:0] opcode;
  line_t line;
  bit [7:0] stag;
} port_event_t;

typedef enum {
  OVERTAKE_UNIQUE,
  OVERTAKE_SHARED,
  OVERTAKE_VICTIM
} overtake_kind_t;

bit watch_ports;
port_event_t snoop_events[$];
port_event_t srsp_events[$];

always @(posedge clk)
  if (rst_n && watch_ports) begin
    if (bank_snp_valid && xbar_snp_ready[bank_snp_core])
      snoop_events.push_back('{cycle, bank_snp_core, 3'(bank_snp_opcode), bank_snp_addr, bank_snp_stag});
    if (xbar_srsp_valid && xbar_srsp_last)
      srsp_events.push_back('{cycle, xbar_srsp_core, xbar_srsp_opcode, xbar_srsp_addr, xbar_srsp_stag});
  end

function automatic int snoops_of(int core, line_t la);
  int count = 0;
  foreach (snoop_events[i]) if (snoop_events[i].core == 3'(core) && snoop_events[i].line == la) count++;
  return count;
endfunction

function automatic int first_snoop(int core, line_t la);
  foreach (snoop_events[i]) if (snoop_events[i].core == 3'(core) && snoop_events[i].line == la) return i;
  return -1;
endfunction

// Snoop answers are told from WriteBack and Evict by their opcode.
function automatic int first_srsp(int core, line_t la, bit answer);
  foreach (srsp_events[i])
    if (srsp_events[i].core == 3'(core) && srsp_events[i].line == la &&
        (srsp_events[i].opcode inside {CL2_SRSP_WRITEBACK, CL2_SRSP_EVICT}) != answer)
      return i;
  return -1;
endfunction

task automatic step_to(longint target);
  while (cycle < target) step();
endtask

// The other holders of a line are snooped exactly once each by a ReadUnique.
task automatic probe_holders(line_t la, int reader);
  bank_op op;
  int earlier[CL2_NCORE];
  bit [CL2_NCORE-1:0] holders;
  foreach (env.agents[c]) holders[c] = env.agents[c].at(la).state != MESI_I;
  foreach (earlier[c]) earlier[c] = snoops_of(c, la);
  issue(reader, CL2_REQ_READ_UNIQUE, la, op);
  wait_done(op);
  wait_quiet();
  foreach (earlier[c])
    if (snoops_of(c, la) - earlier[c] != int'(holders[c]))
      finish_fail($sformatf("core %0d snooped %0d times for %h by a ReadUnique of core %0d, %0d expected", c,
                            snoops_of(c, la) - earlier[c], la, reader, holders[c]));
  if (op.rsp_status != CL2_STATUS_OKAY || op.rsp_opcode != CL2_RSP_DATA_UNIQUE)
    finish_fail($sformatf("ReadUnique of %h by core %0d answered %s status %0d", la, reader,
                          cl2_ref_model::rsp_name(op.rsp_opcode), op.rsp_status));
endtask

// Core 5 holds line a in M and line b in M or E. Core 4 reads a with
// ReadUnique, and core 5 answers that snoop 300 cycles after it arrives.
// The bank then decides a snoop of core 5 for b, which it must hold because
// core 5 owes it the answer for a. The snoop of b comes from a ReadUnique or
// a ReadShared of core 6, or from a miss of core 7 that evicts b (only way 0
// may be allocated). Core 5 writes b back or evicts it before its answer for
// a, and after its WbAck may read b again. Cycles count from core 4's
// request.
task automatic overtaken_round(int round, overtake_kind_t kind, bit dirty, bit rerequest, int release_at);
  int owner = 5;
  line_t a = fresh_line(round % SETS);
  line_t b = fresh_line((round + 1) % SETS);
  line_t c = fresh_line((round + 1) % SETS);
  bit snoop_opcode = (kind == OVERTAKE_SHARED) ? CL2_SNP_SHARED : CL2_SNP_INVALIDATE;
  string snoop_name = (kind == OVERTAKE_SHARED) ? "SnpShared" : "SnpInvalidate";
  string release_name = dirty ? "WriteBack" : "Evict";
  line_data_t released_data;
  bank_op op;
  bank_op take_a;
  bank_op take_b;
  bank_op release_op;
  bank_op again;
  bank_op ops[$];
  port_event_t answer_a;
  port_event_t release_b;
  port_event_t snoop_b;
  port_event_t answer_b;
  int answers_b = 0;
  longint start;
  string where;
  string served;

  if (kind == OVERTAKE_VICTIM) set_masks(16'h0001);

  // set-up
  issue(owner, CL2_REQ_READ_UNIQUE, a, op);
  wait_done(op);
  env.store(owner, a);
  issue(owner, CL2_REQ_READ_UNIQUE, b, op);
  wait_done(op);
  if (dirty) env.store(owner, b);
  wait_quiet();
  if (env.agents[owner].at(a).state != MESI_M || env.agents[owner].at(b).state != (dirty ? MESI_M : MESI_E))
    finish_fail($sformatf("set-up: core 5 holds %h %s and %h %s", a, env.agents[owner].at(a).state.name(), b,
                          env.agents[owner].at(b).state.name()));
  snoop_events.delete();
  srsp_events.delete();
  watch_ports = 1;
  env.agents[owner].snoop_delay = 300;

  // the snoop of a waits at core 5
  start = cycle;
  issue(4, CL2_REQ_READ_UNIQUE, a, take_a);
  while (!(env.agents[owner].snp_full && env.agents[owner].snp_line == a)) begin
    step();
    if (cycle - start > 100) finish_fail($sformatf("no SnpInvalidate of %h to core 5 within 100 cycles", a));
  end

  // the snoop of b is decided and held
  step_to(start + 10);
  case (kind)
    OVERTAKE_UNIQUE: issue(6, CL2_REQ_READ_UNIQUE, b, take_b);
    OVERTAKE_SHARED: issue(6, CL2_REQ_READ_SHARED, b, take_b);
    default: issue(7, CL2_REQ_READ_SHARED, c, take_b);
  endcase
  step_to(start + release_at);
  if (take_b.t_p0 < 0 || cycle - take_b.t_p0 < 20)
    finish_fail($sformatf("scenario not reached: the request that snoops %h entered the bank at cycle %0d, %s at %0d",
                          b, take_b.t_p0 - start, release_name, release_at));
  if (snoops_of(owner, b) != 0 || !env.agents[owner].snp_full)
    finish_fail($sformatf("scenario not reached: core 5 answered for %h or was snooped for %h by cycle %0d", a, b,
                          release_at));

  // core 5 gives b up first
  released_data = env.agents[owner].at(b).data;
  if (!env.release_line(owner, b)) finish_fail($sformatf("core 5 could not send its %s of %h", release_name, b));
  release_op = env.agents[owner].at(b).busy;
  if (rerequest) begin
    while (!release_op.done && snoops_of(owner, b) == 0) begin
      step();
      if (cycle - start > 1000) finish_fail($sformatf("no WbAck for the %s of %h within 1000 cycles", release_name, b));
    end
    if (snoops_of(owner, b) != 0)
      finish_fail($sformatf("scenario not reached: %s of %h to core 5 before the WbAck of its %s", snoop_name, b,
                            release_name));
    issue(owner, CL2_REQ_READ_SHARED, b, again);
  end

  // the answer for a, then the held snoop of b
  while (first_srsp(owner, a, 1) < 0) begin
    step();
    if (cycle - start > 1000) finish_fail($sformatf("core 5 did not answer the snoop of %h within 1000 cycles", a));
  end
  answer_a = srsp_events[first_srsp(owner, a, 1)];
  while (first_snoop(owner, b) < 0) begin
    step();
    if (cycle - answer_a.cycle > 200)
      finish_fail($sformatf("held %s of %h never sent to core 5: nothing by cycle %0d, 200 after its answer for %h at %0d",
                            snoop_name, b, cycle - start, a, answer_a.cycle - start));
  end

  ops.push_back(take_a);
  ops.push_back(take_b);
  ops.push_back(release_op);
  if (rerequest) ops.push_back(again);
  wait_all(ops, 3000, $sformatf("the %s of %h crossed a held %s", release_name, b, snoop_name));
  wait_quiet();
  watch_ports = 0;
  env.agents[owner].snoop_delay = -1;

  // the held snoop: once, after the release and the answer for a, answered SnpRespI
  where = $sformatf("round %0d, %s of %h:", round, snoop_name, b);
  if (snoops_of(owner, b) != 1)
    finish_fail($sformatf("%s sent %0d times to core 5, once expected", where, snoops_of(owner, b)));
  snoop_b = snoop_events[first_snoop(owner, b)];
  release_b = srsp_events[first_srsp(owner, b, 0)];
  if (snoop_b.opcode != 3'(snoop_opcode)) finish_fail($sformatf("%s sent with opcode %0d", where, snoop_b.opcode));
  if (snoop_b.cycle <= answer_a.cycle)
    finish_fail($sformatf("%s sent at cycle %0d, before core 5 answered for %h at %0d", where, snoop_b.cycle - start, a,
                          answer_a.cycle - start));
  if (release_b.cycle >= snoop_b.cycle)
    finish_fail($sformatf("scenario not reached: %s sent at cycle %0d, the %s reached the bank at %0d", where,
                          snoop_b.cycle - start, release_name, release_b.cycle - start));
  if (answer_a.opcode != CL2_SRSP_INV_DATA)
    finish_fail($sformatf("core 5 answered the snoop of %h with opcode %0d from M", a, answer_a.opcode));
  foreach (srsp_events[i])
    if (srsp_events[i].core == 3'(owner) && srsp_events[i].stag == snoop_b.stag && srsp_events[i].cycle > snoop_b.cycle
        && !(srsp_events[i].opcode inside {CL2_SRSP_WRITEBACK, CL2_SRSP_EVICT})) begin
      if (answers_b == 0) answer_b = srsp_events[i];
      answers_b++;
    end
  if (answers_b != 1 || answer_b.opcode != CL2_SRSP_INV)
    finish_fail($sformatf("%s answered %0d times by core 5, first with opcode %0d, once with SnpRespI expected", where,
                          answers_b, answer_b.opcode));

  // every requester served
  if (release_op.rsp_opcode != CL2_RSP_WB_ACK || release_op.rsp_status != CL2_STATUS_OKAY)
    finish_fail($sformatf("%s %s of %h answered %s status %0d", where, release_name, b,
                          cl2_ref_model::rsp_name(release_op.rsp_opcode), release_op.rsp_status));
  if (take_a.rsp_opcode != CL2_RSP_DATA_UNIQUE || take_a.rsp_status != CL2_STATUS_OKAY)
    finish_fail($sformatf("ReadUnique of %h by core 4 answered %s status %0d", a,
                          cl2_ref_model::rsp_name(take_a.rsp_opcode), take_a.rsp_status));
  case (kind)
    OVERTAKE_VICTIM:
    if (take_b.rsp_status != CL2_STATUS_OKAY)
      finish_fail($sformatf("%s miss of core 7 on %h answered status %0d", where, c, take_b.rsp_status));
    default: begin
      bit [2:0] expected = (kind == OVERTAKE_SHARED) ? CL2_RSP_DATA_SHARED : CL2_RSP_DATA_UNIQUE;
      if (take_b.rsp_opcode != expected || take_b.rsp_status != CL2_STATUS_OKAY)
        finish_fail($sformatf("%s core 6 answered %s status %0d, %s expected", where,
                              cl2_ref_model::rsp_name(take_b.rsp_opcode), take_b.rsp_status,
                              cl2_ref_model::rsp_name(expected)));
      if (dirty && env.agents[6].at(b).data != released_data)
        finish_fail($sformatf("%s core 6 was not given the data of core 5's WriteBack", where));
    end
  endcase
  if (rerequest) begin
    if (snoop_b.cycle <= again.t_create || snoop_b.cycle >= again.t_grant)
      finish_fail($sformatf("%s sent at cycle %0d, core 5's ReadShared was sent at %0d and answered at %0d", where,
                            snoop_b.cycle - start, again.t_create - start, again.t_grant - start));
    if (again.t_grant <= answer_b.cycle)
      finish_fail($sformatf("%s core 5 granted %h at cycle %0d, before its SnpRespI at %0d", where, b,
                            again.t_grant - start, answer_b.cycle - start));
    if (again.rsp_status != CL2_STATUS_OKAY || !(again.rsp_opcode inside {CL2_RSP_DATA_SHARED, CL2_RSP_DATA_UNIQUE}))
      finish_fail($sformatf("%s core 5's ReadShared answered %s status %0d", where,
                            cl2_ref_model::rsp_name(again.rsp_opcode), again.rsp_status));
  end
  if (kind == OVERTAKE_VICTIM) served = $sformatf("miss of core 7 served at %0d", take_b.t_grant - start);
  else served = $sformatf("core 6 served at %0d", take_b.t_grant - start);
  if (rerequest) served = {served, $sformatf(", core 5 again at %0d", again.t_grant - start)};
  $display("OVERTAKEN round %0d %s, %s at %0d, WbAck at %0d, answer for a at %0d, snoop of b at %0d, SnpRespI at %0d, %s",
           round, snoop_name, release_name, release_b.cycle - start, release_op.t_grant - start,
           answer_a.cycle - start, snoop_b.cycle - start, answer_b.cycle - start, served);

  // directory state at the ports
  if (kind == OVERTAKE_VICTIM) set_masks(16'h0000);
  watch_ports = 1;
  probe_holders(b, 3);
  probe_holders(a, 2);
  watch_ports = 0;
  drop_all();
endtask

task automatic overtaken_test(overtake_kind_t kind, bit dirty);
  int release_at[4] = '{110, 40, 170, 250};
  int stale = env.stat_stale_snoops;
  cfg.cross_pct = 0;
  cfg.r_err_pct = 0;
  cfg.store_on_grant_pct = 0;
  for (int round = 0; round < 4; round++) overtaken_round(round, kind, dirty, 0, release_at[round]);
  $display("OVERTAKEN snoops after the WbAck: %0d", env.stat_stale_snoops - stale);
endtask

// Core 5 reads b again after its WbAck, while the held snoop is still to be
// sent. The snoop reaches it in the read transient, and its ReadShared is
// served only after the SnpRespI.
task automatic test_overtaken_rerequest();
  overtake_kind_t kinds[6] = '{OVERTAKE_UNIQUE, OVERTAKE_UNIQUE, OVERTAKE_SHARED, OVERTAKE_SHARED, OVERTAKE_VICTIM,
                               OVERTAKE_VICTIM};
  int stale = env.stat_stale_snoops;
  cfg.cross_pct = 0;
  cfg.r_err_pct = 0;
  cfg.store_on_grant_pct = 0;
  for (int round = 0; round < 6; round++) overtaken_round(round, kinds[round], !round[0], 1, (round < 2) ? 110 : 60);
  require(env.stat_stale_snoops - stale, 6, "held snoop reaching a core after its WbAck");
endtask

task automatic run_srsp_test(string name);
  case (name)
    "srsp_inval_shared": test_srsp_inval_shared();
    "srsp_stray": test_srsp_stray();
    "overtaken_mshr_wb": overtaken_test(OVERTAKE_UNIQUE, 1);
    "overtaken_mshr_evict": overtaken_test(OVERTAKE_UNIQUE, 0);
    "overtaken_mshr_shared": overtaken_test(OVERTAKE_SHARED, 1);
    "overtaken_victim_wb": overtaken_test(OVERTAKE_VICTIM, 1);
    "overtaken_victim_evict": overtaken_test(OVERTAKE_VICTIM, 0);
    "overtaken_rerequest": test_overtaken_rerequest();
    default: run_io_test(name);
  endcase
endtask
