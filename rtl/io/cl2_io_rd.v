// Read half of the I/O port, which joins its slot, sequencer and data units.
module cl2_io_rd #(
    parameter integer BANKS  = 4,
    parameter integer SETS   = 512,
    parameter integer SLOTS  = 64,   // read line operations, one line of buffer each
    parameter integer BURSTS = 64
) (
    clk,
    rst_n,
    ar_in_take,
    ar_in_line,
    ar_hold,
    ar_valid,
    ar_id,
    ar_addr,
    ar_len,
    ar_size,
    ar_burst,
    ar_pop,
    head_slot,
    rd_head,
    rd_issue,
    rd_cand_valid,
    rd_cand_slot,
    rd_head_addr,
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
  localparam integer BURST_W = $clog2(BURSTS);
  localparam integer OFFSET_W = 12;
  localparam integer LINES_W = 6;
  localparam integer ROW_W = SLOT_W + 1;
  localparam integer R_COUNT_W = 3;
  localparam integer AXI_LEN_W = 8;
  localparam integer AXI_SIZE_W = 3;
  localparam integer AXI_BURST_W = 2;
  localparam integer AXI_RESP_W = 2;
  /* verilator lint_off UNUSEDPARAM */  // bound assertions read them
  localparam integer WAIT_W = 7;
  localparam integer WAIT_CAP = 2;
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // AR HANDSHAKE
  input wire ar_in_take;
  input wire [CL2_LA_W-1:0] ar_in_line;
  output wire ar_hold;  // hold ARREADY, a bank has WAIT_CAP lines waiting

  // AR QUEUE HEAD
  input wire ar_valid;
  input wire [CL2_IO_ID_W-1:0] ar_id;
  input wire [CL2_PA_W-1:0] ar_addr;
  input wire [AXI_LEN_W-1:0] ar_len;
  input wire [AXI_SIZE_W-1:0] ar_size;
  input wire [AXI_BURST_W-1:0] ar_burst;
  output wire ar_pop;

  // HEADS
  input wire [BANKS*SLOT_W-1:0] head_slot;
  input wire [BANKS-1:0] rd_head;  // the head of the bank is a read
  input wire [BANKS-1:0] rd_issue;  // the read head of the bank is granted
  output wire [BANKS-1:0] rd_cand_valid;
  output wire [BANKS*SLOT_W-1:0] rd_cand_slot;
  output wire [BANKS*CL2_PA_W-1:0] rd_head_addr;

  // READ DATA FROM THE BANKS
  input wire [BANKS-1:0] xbar_rspd_valid;
  input wire [BANKS*CL2_STATUS_W-1:0] bank_rspd_status;
  input wire [BANKS*CL2_TXN_W-1:0] bank_rspd_txn;
  input wire [BANKS-1:0] bank_rspd_half;
  input wire [BANKS*CL2_BEAT_W-1:0] bank_rspd_data;

  // R CHANNEL
  output wire io_axi_rvalid;
  input wire io_axi_rready;
  output wire [CL2_IO_ID_W-1:0] io_axi_rid;
  output wire [CL2_BEAT_W-1:0] io_axi_rdata;
  output wire [AXI_RESP_W-1:0] io_axi_rresp;
  output wire io_axi_rlast;

  // BURST TO SPLITTER
  wire ar_take;
  wire ar_err;
  wire [OFFSET_W-1:0] ar_mask;
  wire [LINES_W-1:0] ar_lines;
  wire [BURST_W-1:0] rb_new;

  // SPLITTER TO SEQUENCER
  wire sp_active;
  wire sp_first;
  wire sp_alloc;
  wire sp_done;
  wire [BURST_W-1:0] sp_burst;
  wire [GID_W-1:0] sp_prev;
  wire [GID_W-1:0] sp_gid;
  wire [SLOTS-1:0] rs_next_valid;
  wire [SLOTS*GID_W-1:0] rs_next;
  wire [2*SLOTS-1:0] rs_arrived;
  wire [BANKS*GID_W-1:0] rsp_gid;

  // SEQUENCER TO SLOTS AND DATA
  wire release_valid;
  wire [GID_W-1:0] release_slot;
  wire go;
  wire sel_err;
  wire sel_last;
  wire [BANK_IDX_W-1:0] sel_bank;
  wire [CL2_IO_ID_W-1:0] sel_id;
  wire [GID_W-1:0] sel_head;
  wire sel_half;
  wire [BANKS-1:0] ram_re;
  wire [ROW_W-1:0] ram_raddr;
  wire [R_COUNT_W-1:0] r_count;
  wire beat_valid_s1;
  wire beat_valid_s2;

  // SLOTS
  cl2_io_rslot #(
      .BANKS (BANKS),
      .SETS  (SETS),
      .SLOTS (SLOTS),
      .BURSTS(BURSTS)
  ) u_slot (
      .clk            (clk),
      .rst_n          (rst_n),
      .ar_in_take     (ar_in_take),
      .ar_in_line     (ar_in_line),
      .ar_hold        (ar_hold),
      .ar_addr        (ar_addr),
      .ar_take        (ar_take),
      .ar_err         (ar_err),
      .ar_mask        (ar_mask),
      .ar_lines       (ar_lines),
      .rb_new         (rb_new),
      .sp_active      (sp_active),
      .sp_first       (sp_first),
      .sp_alloc       (sp_alloc),
      .sp_done        (sp_done),
      .sp_burst       (sp_burst),
      .sp_prev        (sp_prev),
      .sp_gid         (sp_gid),
      .head_slot      (head_slot),
      .rd_head        (rd_head),
      .rd_issue       (rd_issue),
      .rd_cand_valid  (rd_cand_valid),
      .rd_cand_slot   (rd_cand_slot),
      .rd_head_addr   (rd_head_addr),
      .release_valid  (release_valid),
      .release_slot   (release_slot),
      .rs_next_valid  (rs_next_valid),
      .rs_next        (rs_next),
      .rs_arrived     (rs_arrived),
      .xbar_rspd_valid(xbar_rspd_valid),
      .bank_rspd_txn  (bank_rspd_txn),
      .bank_rspd_half (bank_rspd_half),
      .rsp_gid        (rsp_gid)
  );

  // BURSTS AND R SEQUENCER
  cl2_io_rseq #(
      .BANKS (BANKS),
      .SLOTS (SLOTS),
      .BURSTS(BURSTS)
  ) u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .ar_valid       (ar_valid),
      .ar_id          (ar_id),
      .ar_addr        (ar_addr),
      .ar_len         (ar_len),
      .ar_size        (ar_size),
      .ar_burst       (ar_burst),
      .ar_pop         (ar_pop),
      .ar_take        (ar_take),
      .ar_err         (ar_err),
      .ar_mask        (ar_mask),
      .ar_lines       (ar_lines),
      .rb_new         (rb_new),
      .sp_active      (sp_active),
      .sp_first       (sp_first),
      .sp_alloc       (sp_alloc),
      .sp_done        (sp_done),
      .sp_burst       (sp_burst),
      .sp_prev        (sp_prev),
      .sp_gid         (sp_gid),
      .rs_next_valid  (rs_next_valid),
      .rs_next        (rs_next),
      .rs_arrived     (rs_arrived),
      .xbar_rspd_valid(xbar_rspd_valid),
      .bank_rspd_half (bank_rspd_half),
      .rsp_gid        (rsp_gid),
      .r_count        (r_count),
      .beat_valid_s1  (beat_valid_s1),
      .beat_valid_s2  (beat_valid_s2),
      .go             (go),
      .sel_err        (sel_err),
      .sel_last       (sel_last),
      .sel_bank       (sel_bank),
      .sel_id         (sel_id),
      .sel_head       (sel_head),
      .sel_half       (sel_half),
      .ram_re         (ram_re),
      .ram_raddr      (ram_raddr),
      .release_valid  (release_valid),
      .release_slot   (release_slot)
  );

  // R DATA PATH
  cl2_io_rdata #(
      .BANKS(BANKS),
      .SLOTS(SLOTS)
  ) u_data (
      .clk             (clk),
      .rst_n           (rst_n),
      .go              (go),
      .sel_err         (sel_err),
      .sel_last        (sel_last),
      .sel_bank        (sel_bank),
      .sel_id          (sel_id),
      .sel_head        (sel_head),
      .sel_half        (sel_half),
      .ram_re          (ram_re),
      .ram_raddr       (ram_raddr),
      .r_count         (r_count),
      .beat_valid_s1   (beat_valid_s1),
      .beat_valid_s2   (beat_valid_s2),
      .xbar_rspd_valid (xbar_rspd_valid),
      .bank_rspd_status(bank_rspd_status),
      .bank_rspd_txn   (bank_rspd_txn),
      .bank_rspd_half  (bank_rspd_half),
      .bank_rspd_data  (bank_rspd_data),
      .io_axi_rvalid   (io_axi_rvalid),
      .io_axi_rready   (io_axi_rready),
      .io_axi_rid      (io_axi_rid),
      .io_axi_rdata    (io_axi_rdata),
      .io_axi_rresp    (io_axi_rresp),
      .io_axi_rlast    (io_axi_rlast)
  );

endmodule
