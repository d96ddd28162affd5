// SINGLE ALLOWED WAY
// Every core may allocate in way 15 only, and seven cores miss on seven lines
// of one set together. Each miss evicts the one before it, and the others
// wait for way 15 and replay when its pin goes. Every miss must be answered.
task automatic test_last_way();
  bank_op op;
  bank_op ops[$];
  cfg.r_err_pct = 0;
  set_masks(16'h8000);
  for (int round = 0; round < 15; round++) begin
    int set = round % SETS;
    ops.delete();
    for (int c = 0; c < 7; c++) begin
      issue(c, CL2_REQ_READ_SHARED, fresh_line(set), op);
      ops.push_back(op);
    end
    wait_all(ops, 3000, $sformatf("round %0d of seven misses allowed only way 15", round));
    foreach (ops[i])
      if (ops[i].rsp_status != CL2_STATUS_OKAY)
        finish_fail($sformatf("core %0d %h answered with status %0d", ops[i].core, ops[i].line,
                              ops[i].rsp_status));
    wait_quiet();
  end
  set_masks(16'h0000);
  drop_all();
endtask

task automatic run_fix_test(string name);
  case (name)
    "last_way": test_last_way();
    default: finish_fail({"unknown test ", name});
  endcase
endtask
