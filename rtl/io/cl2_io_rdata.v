// R data path of the I/O port: read buffers, slot status, beat pipeline and R queue.
module cl2_io_rdata #(
    parameter integer BANKS = 4,
    parameter integer SLOTS = 64
) (
    clk,
    rst_n,
    go,
    sel_err,
    sel_last,
    sel_bank,
    sel_id,
    sel_head,
    sel_half,
    ram_re,
    ram_raddr,
    r_count,
    beat_valid_s1,
    beat_valid_s2,
    xbar_rspd_valid,
    bank_rspd_status,
    bank_rspd_txn,
    bank_rspd_half,
    bank_rspd_data,
    io_axi_rvalid,
    io_axi_rready,
    io_axi_rid,
    io_axi_rdata,
    io_axi_rresp,
    io_axi_rlast
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, each unit uses a few
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOTS_PER_BANK = SLOTS / BANKS;
  localparam integer SLOT_W = $clog2(SLOTS_PER_BANK);
  localparam integer GID_W = $clog2(SLOTS);
  localparam integer BANK_IDX_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam integer ROWS = 2 * SLOTS_PER_BANK;
  localparam integer ROW_W = SLOT_W + 1;
  localparam integer R_DEPTH = 4;
  localparam integer R_COUNT_W = 3;
  localparam integer AXI_RESP_W = 2;
  localparam integer R_W = CL2_IO_ID_W + AXI_RESP_W + 1 + CL2_BEAT_W;

  input wire clk;
  input wire rst_n;

  // SELECTED BEAT
  input wire go;
  input wire sel_err;
  input wire sel_last;
  input wire [BANK_IDX_W-1:0] sel_bank;
  input wire [CL2_IO_ID_W-1:0] sel_id;
  input wire [GID_W-1:0] sel_head;
  input wire sel_half;
  input wire [BANKS-1:0] ram_re;
  input wire [ROW_W-1:0] ram_raddr;

  // R QUEUE FILL
  output wire [R_COUNT_W-1:0] r_count;
  output reg beat_valid_s1;
  output reg beat_valid_s2;

  // READ DATA FROM THE BANKS
  input wire [BANKS-1:0] xbar_rspd_valid;
  input wire [BANKS*CL2_STATUS_W-1:0] bank_rspd_status;
  /* verilator lint_off UNUSEDSIGNAL */  // the slot is the low bits of the transaction ID
  input wire [BANKS*CL2_TXN_W-1:0] bank_rspd_txn;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BANKS-1:0] bank_rspd_half;
  input wire [BANKS*CL2_BEAT_W-1:0] bank_rspd_data;

  // R CHANNEL
  output wire io_axi_rvalid;
  input wire io_axi_rready;
  output wire [CL2_IO_ID_W-1:0] io_axi_rid;
  output wire [CL2_BEAT_W-1:0] io_axi_rdata;
  output wire [AXI_RESP_W-1:0] io_axi_rresp;
  output wire io_axi_rlast;

  function [AXI_RESP_W-1:0] resp_of;
    input [CL2_STATUS_W-1:0] status;
    begin
      case (status)
        CL2_STATUS_OKAY: resp_of = CL2_AXI_OKAY;
        CL2_STATUS_DEC_ERR: resp_of = CL2_AXI_DECERR;
        default: resp_of = CL2_AXI_SLVERR;
      endcase
    end
  endfunction

  reg [2*SLOTS*CL2_STATUS_W-1:0] rs_status;  // [slot*2+half]
  wire [BANKS*CL2_BEAT_W-1:0] ram_rdata;

  reg beat_err_s1;
  reg beat_last_s1;
  reg [BANK_IDX_W-1:0] beat_bank_s1;
  reg [CL2_IO_ID_W-1:0] beat_id_s1;
  reg [GID_W-1:0] beat_slot_s1;
  reg beat_half_s1;
  reg [CL2_STATUS_W-1:0] beat_status_s1;
  reg beat_err_s2;
  reg beat_last_s2;
  reg [BANK_IDX_W-1:0] beat_bank_s2;
  reg [CL2_IO_ID_W-1:0] beat_id_s2;
  reg [AXI_RESP_W-1:0] beat_resp_s2;
  reg [CL2_BEAT_W-1:0] beat_data_s2;
  /* verilator lint_off UNUSEDSIGNAL */  // checked by the bound assertions
  wire r_fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [R_W-1:0] r_fifo_out;

  genvar gb;

  // READ BUFFER
  // One array per bank, so every bank can deliver a beat in every cycle.
  // Row {slot, half}.
  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_buffer
      cl2_ram_1r1w #(
          .DEPTH(ROWS),
          .WIDTH(CL2_BEAT_W)
      ) u_buffer (
          .clk  (clk),
          .re   (ram_re[gb]),
          .raddr(ram_raddr),
          .rdata(ram_rdata[gb*CL2_BEAT_W+:CL2_BEAT_W]),
          .we   (xbar_rspd_valid[gb]),
          .waddr({bank_rspd_txn[gb*CL2_TXN_W+:SLOT_W], bank_rspd_half[gb]}),
          .wdata(bank_rspd_data[gb*CL2_BEAT_W+:CL2_BEAT_W])
      );
    end
  endgenerate

  // SLOT STATUS
  // Written when a half arrives, read by the beat in S1.
  always @(posedge clk) begin : status_write
    integer b;
    integer s;
    integer g;

    for (b = 0; b < BANKS; b = b + 1) begin
      for (s = 0; s < SLOTS_PER_BANK; s = s + 1) begin
        g = b * SLOTS_PER_BANK + s;
        if (xbar_rspd_valid[b] && bank_rspd_txn[b*CL2_TXN_W+:SLOT_W] == s[SLOT_W-1:0]) begin
          if (bank_rspd_half[b]) begin
            rs_status[(g*2+1)*CL2_STATUS_W+:CL2_STATUS_W] <=
                bank_rspd_status[b*CL2_STATUS_W+:CL2_STATUS_W];
          end else begin
            rs_status[g*2*CL2_STATUS_W+:CL2_STATUS_W] <=
                bank_rspd_status[b*CL2_STATUS_W+:CL2_STATUS_W];
          end
        end
      end
    end
  end

  // R PIPELINE
  // Selection in S0, buffer read and status lookup in S1, data in S2. Beats
  // are started only while the R queue has room for every beat in flight.
  // The slot read in S1 may be given to a new line in S1, but its status
  // is only rewritten when a new line arrives for it, long after.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= 1'b0;
      beat_valid_s2 <= 1'b0;
    end else begin
      beat_valid_s1 <= go;
      beat_valid_s2 <= beat_valid_s1;
    end
  end

  always @(*) begin : slot_status
    integer g;

    beat_status_s1 = {CL2_STATUS_W{1'b0}};
    for (g = 0; g < 2 * SLOTS; g = g + 1) begin
      beat_status_s1 = beat_status_s1 | (rs_status[g*CL2_STATUS_W+:CL2_STATUS_W]
          & {CL2_STATUS_W{{beat_slot_s1, beat_half_s1} == g[GID_W:0]}});
    end
  end

  always @(posedge clk) begin
    if (go) begin
      beat_err_s1  <= sel_err;
      beat_last_s1 <= sel_last;
      beat_bank_s1 <= sel_bank;
      beat_id_s1   <= sel_id;
      beat_slot_s1 <= sel_head;
      beat_half_s1 <= sel_half;
    end
    if (beat_valid_s1) begin
      beat_err_s2  <= beat_err_s1;
      beat_last_s2 <= beat_last_s1;
      beat_bank_s2 <= beat_bank_s1;
      beat_id_s2   <= beat_id_s1;
      beat_resp_s2 <= beat_err_s1 ? CL2_AXI_SLVERR : resp_of(beat_status_s1);
    end
  end

  // Error bursts read no line, so their beats carry zeros rather than stale
  // buffer contents.
  always @(*) begin : beat_data
    integer b;

    beat_data_s2 = {CL2_BEAT_W{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      beat_data_s2 = beat_data_s2 | (ram_rdata[b*CL2_BEAT_W+:CL2_BEAT_W]
          & {CL2_BEAT_W{!beat_err_s2 && beat_bank_s2 == b[BANK_IDX_W-1:0]}});
    end
  end

  cl2_fifo #(
      .DEPTH(R_DEPTH),
      .WIDTH(R_W)
  ) u_r_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_valid_s2),
      .in_ready (r_fifo_ready),
      .in_data  ({beat_id_s2, beat_resp_s2, beat_last_s2, beat_data_s2}),
      .out_valid(io_axi_rvalid),
      .out_ready(io_axi_rready),
      .out_data (r_fifo_out),
      .count    (r_count)
  );

  assign {io_axi_rid, io_axi_rresp, io_axi_rlast, io_axi_rdata} = r_fifo_out;

endmodule
