// Functional coverage of a core port: credits used up and reset in traffic.
module cl2_port_cov (
    input logic clk,
    input logic rst_n,
    input logic core_link_l2_ready,
    input logic core_req_valid,
    input logic core_req_credit,
    input logic core_snp_valid,
    input logic core_snp_credit,
    input logic core_srsp_valid,
    input logic core_srsp_last,
    input logic core_srsp_credit,
    input logic core_rsp_valid,
    input logic core_rsp_last,
    input logic [2:0] core_rsp_opcode,
    input logic core_rsp_credit,
    input logic core_ack_valid,
    input logic core_ack_credit
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // CREDIT COUNTS
  // Counted from the port as each holder sees them. A credit pulse can be
  // used from the next cycle, so a send that finds one credit left uses
  // the last one.
  logic [4:0] req_held;
  logic [4:0] snp_held;
  logic [4:0] srsp_held;
  logic [4:0] rsp_held;
  logic [4:0] ack_held;
  logic srsp_mid;
  logic rsp_mid;
  logic srsp_send;
  logic rsp_send;
  logic [7:0] open_reqs;

  assign srsp_send = core_srsp_valid && !srsp_mid;
  assign rsp_send  = core_rsp_valid && !rsp_mid;

  covergroup cg_port_credit_zero with function sample (logic [2:0] channel);
    cp_channel: coverpoint channel {
      bins req = {3'd0};
      bins snp = {3'd1};
      bins srsp = {3'd2};
      bins rsp = {3'd3};
      // An ACK credit comes back in the cycle after its CompAck and a core
      // sends at most one CompAck a cycle, so at most two of the four are
      // ever in use.
      ignore_bins ack = {3'd4};
    }
  endgroup

  cg_port_credit_zero u_credit_zero = new();

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_held  <= '0;
      snp_held  <= '0;
      srsp_held <= '0;
      rsp_held  <= '0;
      ack_held  <= '0;
      srsp_mid  <= 1'b0;
      rsp_mid   <= 1'b0;
      open_reqs <= '0;
    end else if (!core_link_l2_ready) begin
      req_held  <= '0;
      snp_held  <= '0;
      srsp_held <= '0;
      rsp_held  <= '0;
      ack_held  <= '0;
    end else begin
      if (core_srsp_valid) srsp_mid <= !core_srsp_last;
      if (core_rsp_valid) rsp_mid <= !core_rsp_last;
      req_held  <= req_held + 5'(core_req_credit) - 5'(core_req_valid);
      snp_held  <= snp_held + 5'(core_snp_credit) - 5'(core_snp_valid);
      srsp_held <= srsp_held + 5'(core_srsp_credit) - 5'(srsp_send);
      rsp_held  <= rsp_held + 5'(core_rsp_credit) - 5'(rsp_send);
      ack_held  <= ack_held + 5'(core_ack_credit) - 5'(core_ack_valid);
      if (core_req_valid && req_held == 5'd1) u_credit_zero.sample(3'd0);
      if (core_snp_valid && snp_held == 5'd1) u_credit_zero.sample(3'd1);
      if (srsp_send && srsp_held == 5'd1) u_credit_zero.sample(3'd2);
      if (rsp_send && rsp_held == 5'd1) u_credit_zero.sample(3'd3);
      if (core_ack_valid && ack_held == 5'd1) u_credit_zero.sample(3'd4);
      open_reqs <= open_reqs + 8'(core_req_valid) -
          8'(rsp_send && core_rsp_opcode != CL2_RSP_WB_ACK);
    end
  end

  // RESET IN MID-TRAFFIC
  logic rst_q;
  logic [1:0] busy_q;

  covergroup cg_port_reset with function sample (logic [1:0] busy);
    cp_requests: coverpoint busy[0] {bins busy = {1};}
    cp_srsp: coverpoint busy[1] {bins busy = {1};}
  endgroup

  cg_port_reset u_reset = new();

  initial rst_q = 1'b0;

  always @(posedge clk) begin
    rst_q  <= rst_n;
    busy_q <= rst_n ? {core_srsp_valid || srsp_held != 5'd2, open_reqs != 8'd0} : 2'd0;
    if (rst_q && !rst_n) u_reset.sample(busy_q);
  end

endmodule

bind cl2_core_adapter cl2_port_cov u_cl2_port_cov (
    .clk               (clk),
    .rst_n             (rst_n),
    .core_link_l2_ready(core_link_l2_ready),
    .core_req_valid    (core_req_valid),
    .core_req_credit   (core_req_credit),
    .core_snp_valid    (core_snp_valid),
    .core_snp_credit   (core_snp_credit),
    .core_srsp_valid   (core_srsp_valid),
    .core_srsp_last    (core_srsp_last),
    .core_srsp_credit  (core_srsp_credit),
    .core_rsp_valid    (core_rsp_valid),
    .core_rsp_last     (core_rsp_last),
    .core_rsp_opcode   (core_rsp_opcode),
    .core_rsp_credit   (core_rsp_credit),
    .core_ack_valid    (core_ack_valid),
    .core_ack_credit   (core_ack_credit)
);
