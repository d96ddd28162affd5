// Prefetched-way bits, one per way and set, for the first demand hit event.
module cl2_bank_pfuse #(
    parameter integer SETS = 512
) (
    clk,
    rst_n,
    pfu_read_p2,
    pfu_set_p2,
    pfu_set_p3,
    pfu_set_p4,
    pfu_install,
    pfu_inst_way,
    pfu_inst_pf,
    pfu_hit,
    pfu_hit_way,
    pfu_useful,
    pfu_first_hit_p4
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SET_W = $clog2(SETS);

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire pfu_read_p2;
  input wire [SET_W-1:0] pfu_set_p2;
  input wire [SET_W-1:0] pfu_set_p3;  // the set at P4 in the next cycle
  input wire [SET_W-1:0] pfu_set_p4;
  input wire pfu_install;  // an install writes its way at P4
  input wire [CL2_WAY_W-1:0] pfu_inst_way;
  input wire pfu_inst_pf;  // the install is a prefetch
  input wire pfu_hit;  // a core request hits at P4
  input wire [CL2_WAY_W-1:0] pfu_hit_way;
  output reg pfu_useful;
  output wire pfu_first_hit_p4;  // the same hit at P4, for prefetch training

  // ROW READ AT P2, IN THE READ REGISTER AT P4
  // The row is read two cycles ahead and the RAM writes a row at the end of
  // the cycle after its request, so the rows written by the two operations
  // ahead are forwarded. Their set compares are made a cycle early against
  // the set at P3, so the forward select at P4 comes from flops.
  wire [CL2_WAYS-1:0] row_ram_p4;
  reg [CL2_WAYS-1:0] row_p4;
  reg [1:0] wr_v_q;
  reg [SET_W-1:0] wr_set_q[0:1];
  reg [CL2_WAYS-1:0] wr_row_q[0:1];
  reg [1:0] wr_set_eq_q;  // wr_set_q[i] equals pfu_set_p4

  always @(*) begin
    row_p4 = row_ram_p4;
    if (wr_v_q[1] && wr_set_eq_q[1]) begin
      row_p4 = wr_row_q[1];
    end
    if (wr_v_q[0] && wr_set_eq_q[0]) begin
      row_p4 = wr_row_q[0];
    end
  end

  // ROW UPDATE AT P4
  // An install sets its way's bit for a prefetch and clears it otherwise. The
  // first demand hit on a set bit counts and clears it.
  wire hit_pf = pfu_hit && row_p4[pfu_hit_way];

  assign pfu_first_hit_p4 = hit_pf;
  wire wr_v = pfu_install || hit_pf;
  reg [CL2_WAYS-1:0] wr_row;

  always @(*) begin
    wr_row = row_p4;
    if (hit_pf) begin
      wr_row[pfu_hit_way] = 1'b0;
    end
    if (pfu_install) begin
      wr_row[pfu_inst_way] = pfu_inst_pf;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_v_q     <= 2'b00;
      pfu_useful <= 1'b0;
    end else begin
      wr_v_q     <= {wr_v_q[0], wr_v};
      pfu_useful <= hit_pf;
    end
  end

  always @(posedge clk) begin
    wr_set_q[0] <= pfu_set_p4;
    wr_row_q[0] <= wr_row;
    wr_set_q[1] <= wr_set_q[0];
    wr_row_q[1] <= wr_row_q[0];
    wr_set_eq_q <= {wr_set_q[0] == pfu_set_p3, pfu_set_p4 == pfu_set_p3};
  end

  // Rows start unknown after reset. A bit is only used on a hit, and every
  // valid way has been installed since reset, which wrote its bit.
  cl2_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(CL2_WAYS)
  ) u_bits (
      .clk  (clk),
      .re   (pfu_read_p2),
      .raddr(pfu_set_p2),
      .rdata(row_ram_p4),
      .we   (wr_v),
      .waddr(pfu_set_p4),
      .wdata(wr_row)
  );

endmodule
