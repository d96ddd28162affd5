// Functional coverage of maintenance and scrub operations at P4.
module cl2_bank_mnt_cov (
    input logic        clk,
    input logic        mnt_v_p4,
    input logic        mnt_new_p4,
    input logic [ 2:0] mnt_op_p4,
    input logic        hit_p4,
    input logic [12:0] hdir_p4,
    input logic        busy_p4,
    input logic        vic_hit_p4
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [3:0] LINE_ABSENT = 4'd0;
  localparam logic [3:0] LINE_BUSY = 4'd1;
  localparam logic [3:0] LINE_VICTIM = 4'd2;
  localparam logic [3:0] LINE_CLEAN = 4'd3;
  localparam logic [3:0] LINE_DIRTY = 4'd4;
  localparam logic [3:0] LINE_SHARED_CLEAN = 4'd5;
  localparam logic [3:0] LINE_SHARED_DIRTY = 4'd6;
  localparam logic [3:0] LINE_OWNED_CLEAN = 4'd7;
  localparam logic [3:0] LINE_OWNED_DIRTY = 4'd8;

  logic [3:0] state;
  logic dirty;
  logic shared;

  assign dirty  = hdir_p4[CL2_DIR_DIRTY];
  assign shared = hdir_p4[CL2_DIR_SHARER_LSB+:CL2_NCORE] != '0;

  always_comb begin
    if (busy_p4) state = LINE_BUSY;
    else if (vic_hit_p4) state = LINE_VICTIM;
    else if (!hit_p4) state = LINE_ABSENT;
    else if (hdir_p4[CL2_DIR_OWNER_V]) state = dirty ? LINE_OWNED_DIRTY : LINE_OWNED_CLEAN;
    else if (shared) state = dirty ? LINE_SHARED_DIRTY : LINE_SHARED_CLEAN;
    else state = dirty ? LINE_DIRTY : LINE_CLEAN;
  end

  // Sampled at the first P4 of each operation
  covergroup cg_mnt_target with function sample (logic [2:0] op, logic [3:0] line_state);
    cp_op: coverpoint op {
      bins clean_addr = {CL2_MOP_CLEAN_ADDR};
      bins clean_inv_addr = {CL2_MOP_CLEAN_INV_ADDR};
      bins clean_way = {CL2_MOP_CLEAN_WAY};
      bins clean_inv_way = {CL2_MOP_CLEAN_INV_WAY};
      bins scrub_way = {CL2_MOP_SCRUB_WAY};
    }
    cp_line: coverpoint line_state {
      bins absent = {LINE_ABSENT};
      bins busy = {LINE_BUSY};
      bins victim = {LINE_VICTIM};
      bins clean = {LINE_CLEAN};
      bins dirty = {LINE_DIRTY};
      bins shared_clean = {LINE_SHARED_CLEAN};
      bins shared_dirty = {LINE_SHARED_DIRTY};
      bins owned_clean = {LINE_OWNED_CLEAN};
      bins owned_dirty = {LINE_OWNED_DIRTY};
    }
    x_op_line: cross cp_op, cp_line;
  endgroup

  cg_mnt_target u_target = new();

  always @(posedge clk) if (mnt_v_p4 && mnt_new_p4) u_target.sample(mnt_op_p4, state);

endmodule

bind cl2_bank_mnt cl2_bank_mnt_cov u_cl2_bank_mnt_cov (
    .clk       (clk),
    .mnt_v_p4  (mnt_v_p4),
    .mnt_new_p4(mnt_new_p4),
    .mnt_op_p4 (mnt_op_p4),
    .hit_p4    (hit_p4),
    .hdir_p4   (hdir_p4),
    .busy_p4   (busy_p4),
    .vic_hit_p4(vic_hit_p4)
);
