// Write half of the I/O port: its control and the line buffer of its write slots.
module cl2_io_wr #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512
) (
    clk,
    rst_n,
    aw_valid,
    aw_id,
    aw_addr,
    aw_len,
    aw_size,
    aw_burst,
    aw_pop,
    w_valid,
    w_data,
    w_strb,
    w_pop,
    head_slot,
    wr_head,
    wr_load,
    wr_issue,
    wr_cand_valid,
    wr_cand_slot,
    wr_head_full,
    wr_head_addr,
    wr_head_burst,
    wr_head_data,
    wr_head_strb,
    xbar_rspc_valid,
    bank_rspc_status,
    bank_rspc_txn,
    io_axi_bvalid,
    io_axi_bready,
    io_axi_bid,
    io_axi_bresp
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, each unit uses a few
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOTS = 16;  // assembled lines waiting for their bank
  localparam integer SLOTS_PER_BANK = SLOTS / BANKS;
  localparam integer SLOT_W = $clog2(SLOTS_PER_BANK);
  localparam integer GID_W = $clog2(SLOTS);
  localparam integer BURST_W = 3;
  localparam integer LANES = CL2_BEAT_BYTES;
  localparam integer AXI_LEN_W = 8;
  localparam integer AXI_SIZE_W = 3;
  localparam integer AXI_BURST_W = 2;
  localparam integer AXI_RESP_W = 2;

  input wire clk;
  input wire rst_n;

  // AW QUEUE HEAD
  input wire aw_valid;
  input wire [CL2_IO_ID_W-1:0] aw_id;
  input wire [CL2_PA_W-1:0] aw_addr;
  input wire [AXI_LEN_W-1:0] aw_len;
  input wire [AXI_SIZE_W-1:0] aw_size;
  input wire [AXI_BURST_W-1:0] aw_burst;
  output wire aw_pop;

  // W QUEUE HEAD
  input wire w_valid;
  input wire [CL2_BEAT_W-1:0] w_data;
  input wire [LANES-1:0] w_strb;
  output wire w_pop;

  // HEADS
  input wire [BANKS*SLOT_W-1:0] head_slot;
  input wire [BANKS-1:0] wr_head;  // the head of the bank is a write
  input wire [BANKS-1:0] wr_load;  // the write candidate becomes the head
  input wire [BANKS-1:0] wr_issue;  // the write head of the bank is granted
  output wire [BANKS-1:0] wr_cand_valid;
  output wire [BANKS*SLOT_W-1:0] wr_cand_slot;
  output wire [BANKS-1:0] wr_head_full;
  output wire [BANKS*CL2_PA_W-1:0] wr_head_addr;
  output wire [BANKS*BURST_W-1:0] wr_head_burst;
  output wire [BANKS*CL2_LINE_W-1:0] wr_head_data;
  output wire [BANKS*CL2_STRB_W-1:0] wr_head_strb;

  // WRITE COMPLETIONS FROM THE BANKS
  input wire [BANKS-1:0] xbar_rspc_valid;
  input wire [BANKS*CL2_STATUS_W-1:0] bank_rspc_status;
  input wire [BANKS*CL2_TXN_W-1:0] bank_rspc_txn;

  // B CHANNEL
  output wire io_axi_bvalid;
  input wire io_axi_bready;
  output wire [CL2_IO_ID_W-1:0] io_axi_bid;
  output wire [AXI_RESP_W-1:0] io_axi_bresp;

  wire buf_write;
  wire [GID_W-1:0] buf_slot;
  wire buf_half;
  wire [LANES-1:0] buf_strb;
  wire buf_close;
  wire [CL2_STRB_W-1:0] buf_line_strb;
  wire [CL2_BEAT_W-1:0] buf_word;

  genvar gb;

  // CONTROL
  cl2_io_wctl #(
      .BANKS(BANKS),
      .SETS (SETS),
      .SLOTS(SLOTS)
  ) u_wctl (
      .clk             (clk),
      .rst_n           (rst_n),
      .aw_valid        (aw_valid),
      .aw_id           (aw_id),
      .aw_addr         (aw_addr),
      .aw_len          (aw_len),
      .aw_size         (aw_size),
      .aw_burst        (aw_burst),
      .aw_pop          (aw_pop),
      .w_valid         (w_valid),
      .w_strb          (w_strb),
      .w_pop           (w_pop),
      .head_slot       (head_slot),
      .wr_head         (wr_head),
      .wr_issue        (wr_issue),
      .wr_cand_valid   (wr_cand_valid),
      .wr_cand_slot    (wr_cand_slot),
      .wr_head_addr    (wr_head_addr),
      .wr_head_burst   (wr_head_burst),
      .buf_write       (buf_write),
      .buf_slot        (buf_slot),
      .buf_half        (buf_half),
      .buf_strb        (buf_strb),
      .buf_close       (buf_close),
      .buf_line_strb   (buf_line_strb),
      .xbar_rspc_valid (xbar_rspc_valid),
      .bank_rspc_status(bank_rspc_status),
      .bank_rspc_txn   (bank_rspc_txn),
      .io_axi_bvalid   (io_axi_bvalid),
      .io_axi_bready   (io_axi_bready),
      .io_axi_bid      (io_axi_bid),
      .io_axi_bresp    (io_axi_bresp)
  );

  // WORD COLLECTOR
  cl2_io_collect u_collect (
      .clk       (clk),
      .beat_valid(buf_write),
      .beat_half (buf_half),
      .beat_strb (buf_strb),
      .beat_data (w_data),
      .word_data (buf_word)
  );

  // SLOT BUFFERS
  // One per bank. Slot g of the control is slot g mod SLOTS_PER_BANK of
  // bank g / SLOTS_PER_BANK.
  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_wbuf
      wire in_bank = ({1'b0, buf_slot} >> SLOT_W) == gb;

      cl2_io_wbuf #(
          .SLOTS(SLOTS_PER_BANK)
      ) u_wbuf (
          .clk        (clk),
          .write_valid(buf_write && in_bank),
          .write_slot (buf_slot[SLOT_W-1:0]),
          .write_half (buf_half),
          .write_data (buf_word),
          .close_valid(buf_close && in_bank),
          .close_slot (buf_slot[SLOT_W-1:0]),
          .close_strb (buf_line_strb),
          .load_valid (wr_load[gb]),
          .load_slot  (wr_cand_slot[gb*SLOT_W+:SLOT_W]),
          .head_slot  (head_slot[gb*SLOT_W+:SLOT_W]),
          .read_full  (wr_head_full[gb]),
          .read_data  (wr_head_data[gb*CL2_LINE_W+:CL2_LINE_W]),
          .read_strb  (wr_head_strb[gb*CL2_STRB_W+:CL2_STRB_W])
      );
    end
  endgenerate

endmodule
