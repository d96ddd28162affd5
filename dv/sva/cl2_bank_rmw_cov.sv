// Functional coverage of the merge path: ECC events by kind of operation.
module cl2_bank_rmw_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       rmw_in_valid,
    input logic [1:0] rmw_in_kind,
    input logic [7:0] rmw_in_uncorr,
    input logic [7:0] rmw_in_corr,
    input logic       rmw_out_valid,
    input logic [1:0] rmw_out_kind,
    input logic [1:0] rmw_out_err
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  covergroup cg_rmw_ecc with function sample (logic [1:0] kind, logic uncorr);
    cp_kind: coverpoint kind {
      bins amo = {CL2_RMW_AMO}; bins merge = {CL2_RMW_MERGE}; bins scrub = {CL2_RMW_SCRUB};
    }
    cp_ecc: coverpoint uncorr {bins corrected = {0}; bins uncorrectable = {1};}
    x_kind_ecc: cross cp_kind, cp_ecc;
  endgroup

  covergroup cg_rmw_result with function sample (logic [1:0] kind, logic [1:0] err);
    cp_kind: coverpoint kind {
      bins amo = {CL2_RMW_AMO}; bins merge = {CL2_RMW_MERGE}; bins scrub = {CL2_RMW_SCRUB};
    }
    cp_err: coverpoint err {bins okay = {CL2_STATUS_OKAY}; bins ecc_err = {CL2_STATUS_ECC_ERR};}
    x_kind_err: cross cp_kind, cp_err;
  endgroup

  cg_rmw_ecc u_ecc = new();
  cg_rmw_result u_result = new();

  always @(posedge clk) begin
    if (rst_n && rmw_in_valid) begin
      if (|rmw_in_uncorr) u_ecc.sample(rmw_in_kind, 1'b1);
      else if (|rmw_in_corr) u_ecc.sample(rmw_in_kind, 1'b0);
    end
    if (rst_n && rmw_out_valid) u_result.sample(rmw_out_kind, rmw_out_err);
  end

endmodule

bind cl2_bank_rmw cl2_bank_rmw_cov u_cl2_bank_rmw_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .rmw_in_valid (rmw_in_valid),
    .rmw_in_kind  (rmw_in_kind),
    .rmw_in_uncorr(rmw_in_uncorr),
    .rmw_in_corr  (rmw_in_corr),
    .rmw_out_valid(rmw_out_valid),
    .rmw_out_kind (rmw_out_kind),
    .rmw_out_err  (rmw_out_err)
);
