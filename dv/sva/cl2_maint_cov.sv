// Functional coverage of maintenance commands, flushes and their write fences.
module cl2_maint_cov #(
    parameter integer BANKS = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             ctl_init_done,
    input logic             apb_psel,
    input logic             apb_penable,
    input logic             apb_pwrite,
    input logic [     11:0] apb_paddr,
    input logic [     31:0] apb_pwdata,
    input logic             apb_pready,
    input logic             apb_pslverr,
    input logic             op_busy,
    input logic             flush_busy,
    input logic [BANKS-1:0] axm_fence_done,
    input logic [BANKS-1:0] axm_fence_err
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cl2_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [3:0] CMD_FLUSH = 4'd8;
  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_OP = 2'd1;
  localparam logic [1:0] STATE_FLUSH = 2'd2;
  localparam logic [1:0] STATE_INIT = 2'd3;

  // Sampled at the APB write of MNT_CMD, or of FLUSH_CTRL with START set
  covergroup cg_mnt_cmd with function sample (logic [3:0] cmd, logic [1:0] state, logic refused);
    cp_cmd: coverpoint cmd {
      bins clean_addr = {4'd0};
      bins clean_inv_addr = {4'd1};
      bins clean_way = {4'd2};
      bins clean_inv_way = {4'd3};
      bins bad_op = {[4'd4 : 4'd7]};
      bins flush = {CMD_FLUSH};
    }
    cp_state: coverpoint state {
      bins idle = {STATE_IDLE}; bins op_busy = {STATE_OP}; bins flush_busy = {STATE_FLUSH};
    }
    cp_before_init: coverpoint state {bins before_init = {STATE_INIT};}
    cp_refused: coverpoint refused {bins taken = {0}; bins refused = {1};}
    x_cmd_state: cross cp_cmd, cp_state;
  endgroup

  // A write the fence waited for ended with SLVERR or DECERR.
  covergroup cg_mnt_fence with function sample (logic flush, logic err);
    cp_scope: coverpoint flush {bins operation = {0}; bins flush = {1};}
    cp_err: coverpoint err {bins okay = {0}; bins write_error = {1};}
    x_scope_err: cross cp_scope, cp_err;
  endgroup

  cg_mnt_cmd         u_cmd = new();
  cg_mnt_fence       u_fence = new();

  logic        [1:0] state;
  logic              is_cmd;
  logic              is_flush;

  assign write_done = apb_psel && apb_penable && apb_pready && apb_pwrite;
  assign is_cmd = write_done && apb_paddr == CL2_REG_MNT_CMD;
  assign is_flush = write_done && apb_paddr == CL2_REG_FLUSH_CTRL && apb_pwdata[CL2_FLUSH_CTRL_START];

  always_comb begin
    if (!ctl_init_done) state = STATE_INIT;
    else if (flush_busy) state = STATE_FLUSH;
    else if (op_busy) state = STATE_OP;
    else state = STATE_IDLE;
  end

  always @(posedge clk) begin
    if (rst_n && is_cmd) u_cmd.sample({1'b0, apb_pwdata[2:0]}, state, apb_pslverr);
    if (rst_n && is_flush) u_cmd.sample(CMD_FLUSH, state, apb_pslverr);
    for (int bank = 0; bank < BANKS; bank++)
    if (rst_n && axm_fence_done[bank]) u_fence.sample(flush_busy, axm_fence_err[bank]);
  end

  // RESET IN MID-TRAFFIC
  logic rst_q;
  logic [1:0] busy_q;

  covergroup cg_mnt_reset with function sample (logic [1:0] busy);
    cp_operation: coverpoint busy[0] {bins busy = {1};}
    cp_flush: coverpoint busy[1] {bins busy = {1};}
  endgroup

  cg_mnt_reset u_reset = new();

  initial rst_q = 1'b0;

  always @(posedge clk) begin
    rst_q  <= rst_n;
    busy_q <= rst_n ? {flush_busy, op_busy} : 2'd0;
    if (rst_q && !rst_n) u_reset.sample(busy_q);
  end

endmodule

bind cl2_regs cl2_maint_cov #(
    .BANKS(BANKS)
) u_cl2_maint_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctl_init_done (ctl_init_done),
    .apb_psel      (apb_psel),
    .apb_penable   (apb_penable),
    .apb_pwrite    (apb_pwrite),
    .apb_paddr     (apb_paddr),
    .apb_pwdata    (apb_pwdata),
    .apb_pready    (apb_pready),
    .apb_pslverr   (apb_pslverr),
    .op_busy       (u_maint.op_busy_q),
    .flush_busy    (u_maint.flush_busy_q),
    .axm_fence_done(axm_fence_done),
    .axm_fence_err (axm_fence_err)
);
