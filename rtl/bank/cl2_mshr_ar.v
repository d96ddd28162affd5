// AXI read launch and fill beat routing for the MSHR file.
module cl2_mshr_ar #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512,
    parameter integer MSHRS = 32
) (
    clk,
    rst_n,
    line_flat,
    crit_vec,
    ar_need,
    fill_err,
    pipe_p3_ar,
    pipe_p3_ar_mshr,
    pipe_p3_ar_line,
    pipe_p3_ar_half,
    ar_load_need,
    ar_pick,
    mshr_ar_free,
    bank_ar_valid,
    bank_ar_line,
    bank_ar_half,
    bank_ar_mshr,
    axm_ar_ready,
    axm_r_valid,
    axm_r_mshr,
    axm_r_bit,
    axm_r_half,
    axm_r_last,
    axm_r_err,
    axm_r_data,
    mshr_lba_we,
    mshr_lba_waddr,
    mshr_lba_wdata,
    mshr_fill_err,
    mshr_fill_err_line
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  /* verilator lint_off UNUSEDSIGNAL */  // the bank hash ignores bank bits above the bank count
  `include "cl2_defs.vh"
  `include "cl2_geom.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  // PORTS
  input wire clk;
  input wire rst_n;

  // ENTRY STATE
  input wire [MSHRS*CL2_LA_W-1:0] line_flat;
  input wire [MSHRS-1:0] crit_vec;
  input wire [MSHRS-1:0] ar_need;  // deferred reads waiting for the register
  input wire [MSHRS-1:0] fill_err;

  // LAUNCH
  input wire pipe_p3_ar;
  input wire [CL2_MSHR_W-1:0] pipe_p3_ar_mshr;
  input wire [CL2_LA_W-1:0] pipe_p3_ar_line;
  input wire pipe_p3_ar_half;
  output wire ar_load_need;
  output reg [CL2_MSHR_W-1:0] ar_pick;
  output wire mshr_ar_free;
  output wire bank_ar_valid;
  output wire [CL2_LA_W-1:0] bank_ar_line;
  output wire bank_ar_half;
  output wire [CL2_MSHR_W-1:0] bank_ar_mshr;
  input wire axm_ar_ready;

  // FILL BEATS
  input wire axm_r_valid;
  input wire [CL2_MSHR_W-1:0] axm_r_mshr;
  input wire [MSHRS-1:0] axm_r_bit;  // the same index, one-hot
  input wire axm_r_half;
  input wire axm_r_last;
  input wire axm_r_err;
  input wire [CL2_BEAT_W-1:0] axm_r_data;
  output wire mshr_lba_we;
  output wire [CL2_MSHR_W:0] mshr_lba_waddr;
  output wire [CL2_BEAT_W-1:0] mshr_lba_wdata;
  output wire mshr_fill_err;
  output wire [CL2_LA_W-1:0] mshr_fill_err_line;

  // DEFERRED READ PICK
  reg     ar_pick_v;
  integer i;

  always @(*) begin
    ar_pick_v = 1'b0;
    ar_pick   = {CL2_MSHR_W{1'b0}};
    for (i = MSHRS - 1; i >= 0; i = i - 1) begin
      if (ar_need[i]) begin
        ar_pick_v = 1'b1;
        ar_pick   = i[CL2_MSHR_W-1:0];
      end
    end
  end

  // AXI READ REGISTER
  // A read from P3 has priority, and a deferred read waits for a free cycle.
  reg                   ar_v_q;
  reg  [  CL2_LA_W-1:0] ar_line_q;
  reg                   ar_half_q;
  reg  [CL2_MSHR_W-1:0] ar_mshr_q;
  wire                  ar_free = !ar_v_q || axm_ar_ready;

  assign ar_load_need = ar_free && !pipe_p3_ar && ar_pick_v;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_v_q <= 1'b0;
    end else if (pipe_p3_ar || ar_load_need) begin
      ar_v_q <= 1'b1;
    end else if (axm_ar_ready) begin
      ar_v_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (pipe_p3_ar) begin
      ar_line_q <= pipe_p3_ar_line;
      ar_half_q <= pipe_p3_ar_half;
      ar_mshr_q <= pipe_p3_ar_mshr;
    end else if (ar_load_need) begin
      ar_line_q <= line_flat[ar_pick*CL2_LA_W+:CL2_LA_W];
      ar_half_q <= crit_vec[ar_pick];
      ar_mshr_q <= ar_pick;
    end
  end

  assign mshr_ar_free  = ar_free;
  assign bank_ar_valid = ar_v_q;
  assign bank_ar_line  = ar_line_q;
  assign bank_ar_half  = ar_half_q;
  assign bank_ar_mshr  = ar_mshr_q;

  // FILL BEATS INTO LINE BUFFER A
  wire r_done = axm_r_valid && axm_r_last;

  assign mshr_lba_we    = axm_r_valid;
  assign mshr_lba_waddr = {axm_r_mshr, axm_r_half};
  assign mshr_lba_wdata = axm_r_data;
  reg [CL2_LA_W-1:0] r_line;
  integer m;

  always @(*) begin
    r_line = {CL2_LA_W{1'b0}};
    for (m = 0; m < MSHRS; m = m + 1) begin
      r_line = r_line | ({CL2_LA_W{axm_r_bit[m]}} & line_flat[m*CL2_LA_W+:CL2_LA_W]);
    end
  end

  assign mshr_fill_err      = r_done && (axm_r_err || ((fill_err & axm_r_bit) != {MSHRS{1'b0}}));
  assign mshr_fill_err_line = r_line;

endmodule
