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

// SNOOPED READSHARED, OWNER GONE
// Core 0 holds a line in E or M. Core 1 reads it with ReadShared, and core 0
// answers the SnpShared with SnpRespI from E or with SnpRespIData from M. The
// grant stays the one decided before the snoop, DataShared with core 1 a
// sharer. A ReadShared of core 2 then finds a sharer and no owner, so it is
// answered DataShared without snooping core 1.
int snoops_to_core[CL2_NCORE];

always @(posedge clk)
  if (rst_n && bank_snp_valid && xbar_snp_ready[bank_snp_core] && !bank_snp_opcode)
    snoops_to_core[bank_snp_core] <= snoops_to_core[bank_snp_core] + 1;

task automatic test_snooped_rs_gone();
  bank_op op;
  int forwarded = 0;
  cfg.r_err_pct = 0;
  cfg.store_on_grant_pct = 0;
  cfg.cross_pct = 0;
  cfg.e_data_pct = 0;
  cfg.snp_inv_pct = 100;
  for (int round = 0; round < 16; round++) begin
    line_t la = fresh_line(round % SETS);
    bit dirty = round % 2;
    int sfwd_before = sfwd_count;
    int snoops_before;
    issue(0, CL2_REQ_READ_UNIQUE, la, op);
    wait_done(op);
    if (dirty) env.store(0, la);
    wait_quiet();
    if (env.agents[0].at(la).state != (dirty ? MESI_M : MESI_E))
      finish_fail($sformatf("set-up: core 0 holds %h %s", la, env.agents[0].at(la).state.name()));

    issue(1, CL2_REQ_READ_SHARED, la, op);
    wait_done(op);
    if (env.agents[0].at(la).state != MESI_I)
      finish_fail($sformatf("core 0 kept %h %s after its snoop", la, env.agents[0].at(la).state.name()));
    if (op.rsp_status != CL2_STATUS_OKAY || op.rsp_opcode != CL2_RSP_DATA_SHARED)
      finish_fail($sformatf("round %0d: snooped ReadShared of %h whose %s owner answered without the line got %s status %0d, DataShared expected",
                            round, la, dirty ? "dirty" : "clean", cl2_ref_model::rsp_name(op.rsp_opcode),
                            op.rsp_status));
    forwarded += sfwd_count - sfwd_before;
    wait_quiet();

    snoops_before = snoops_to_core[1];
    issue(2, CL2_REQ_READ_SHARED, la, op);
    wait_done(op);
    wait_quiet();
    if (snoops_to_core[1] != snoops_before)
      finish_fail($sformatf("round %0d: SnpShared to core 1 for %h, which the directory should hold as a sharer",
                            round, la));
    if (op.rsp_opcode != CL2_RSP_DATA_SHARED)
      finish_fail($sformatf("round %0d: ReadShared of %h beside sharer core 1 got %s", round, la,
                            cl2_ref_model::rsp_name(op.rsp_opcode)));
    drop_all();
  end
  cfg.snp_inv_pct = 0;
  require(forwarded, 4, "snooped ReadShared answered through the forward path");
  $display("SNOOPED READSHARED %0d of 16 answered through the forward path", forwarded);
endtask

task automatic run_fix_test(string name);
  case (name)
    "last_way": test_last_way();
    "snooped_rs_gone": test_snooped_rs_gone();
    default: finish_fail({"unknown test ", name});
  endcase
endtask
