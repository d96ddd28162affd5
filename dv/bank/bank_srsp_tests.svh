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

task automatic run_srsp_test(string name);
  case (name)
    "srsp_inval_shared": test_srsp_inval_shared();
    default: run_io_test(name);
  endcase
endtask
