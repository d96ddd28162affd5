// Directory repairs for grants answered ECC_ERR.
module cl2_bank_fix #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512
) (
    clk,
    rst_n,
    rsp_fix_v,
    rsp_fix_line,
    rsp_fix_core,
    arb_fix_take,
    fix_valid,
    fix_pick_line,
    fix_pick_core,
    fix_line_flat,
    fix_pend_v,
    fix_full
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  /* verilator lint_off UNUSEDSIGNAL */  // the bank hash ignores bank bits above the bank count
  `include "cl2_defs.vh"
  `include "cl2_geom.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DEPTH = 4;

  // PORTS
  input wire clk;
  input wire rst_n;

  // GRANT FOUND UNCORRECTABLE AT ITS FIRST BEAT
  input wire rsp_fix_v;
  input wire [CL2_LA_W-1:0] rsp_fix_line;
  input wire [CL2_CORE_W-1:0] rsp_fix_core;

  // PICK FOR P0
  input wire arb_fix_take;
  output wire fix_valid;
  output reg [CL2_LA_W-1:0] fix_pick_line;
  output reg [CL2_CORE_W-1:0] fix_pick_core;

  // LINES STILL TO REPAIR
  output wire [DEPTH*CL2_LA_W-1:0] fix_line_flat;
  output wire [DEPTH-1:0] fix_pend_v;
  output wire fix_full;  // for checkers

  // QUEUE
  // Position 0 is the oldest entry. An entry is taken from position 0 and
  // a new one goes behind the last valid entry after the shift.
  reg [DEPTH-1:0] valid_q;
  reg [CL2_LA_W-1:0] line_q[0:DEPTH-1];
  reg [CL2_CORE_W-1:0] core_q[0:DEPTH-1];
  integer k;

  wire take = arb_fix_take && valid_q[0];
  wire [DEPTH-1:0] kept = take ? {1'b0, valid_q[DEPTH-1:1]} : valid_q;
  reg [DEPTH-1:0] push_at;

  always @(*) begin
    push_at = {DEPTH{1'b0}};
    for (k = DEPTH - 1; k >= 0; k = k - 1) begin
      if (!kept[k]) begin
        push_at = {{(DEPTH - 1) {1'b0}}, 1'b1} << k;
      end
    end
    if (!rsp_fix_v) begin
      push_at = {DEPTH{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {DEPTH{1'b0}};
    end else begin
      valid_q <= kept | push_at;
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < DEPTH; k = k + 1) begin
      if (take && (k < DEPTH - 1)) begin
        line_q[k] <= line_q[k+1];
        core_q[k] <= core_q[k+1];
      end
      if (push_at[k]) begin
        line_q[k] <= rsp_fix_line;
        core_q[k] <= rsp_fix_core;
      end
    end
    if (take) begin
      fix_pick_line <= line_q[0];
      fix_pick_core <= core_q[0];
    end
  end

  assign fix_valid  = valid_q[0];
  assign fix_pend_v = valid_q;
  assign fix_full   = &valid_q;

  genvar g;
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_flat
      assign fix_line_flat[g*CL2_LA_W+:CL2_LA_W] = line_q[g];
    end
  endgenerate

endmodule
