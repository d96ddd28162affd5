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

task automatic run_srsp_test(string name);
  case (name)
    "srsp_inval_shared": test_srsp_inval_shared();
    "srsp_stray": test_srsp_stray();
    default: run_io_test(name);
  endcase
endtask
