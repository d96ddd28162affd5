// I/O-coherent AXI4 slave port, request source 8 of the crossbar.
module cl2_io_port #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512
) (
    clk,
    rst_n,
    ctl_init_done,
    io_axi_awvalid,
    io_axi_awready,
    io_axi_awid,
    io_axi_awaddr,
    io_axi_awlen,
    io_axi_awsize,
    io_axi_awburst,
    io_axi_awlock,
    io_axi_awcache,
    io_axi_awprot,
    io_axi_wvalid,
    io_axi_wready,
    io_axi_wdata,
    io_axi_wstrb,
    io_axi_wlast,
    io_axi_bvalid,
    io_axi_bready,
    io_axi_bid,
    io_axi_bresp,
    io_axi_arvalid,
    io_axi_arready,
    io_axi_arid,
    io_axi_araddr,
    io_axi_arlen,
    io_axi_arsize,
    io_axi_arburst,
    io_axi_arlock,
    io_axi_arcache,
    io_axi_arprot,
    io_axi_rvalid,
    io_axi_rready,
    io_axi_rid,
    io_axi_rdata,
    io_axi_rresp,
    io_axi_rlast,
    iop_req_valid,
    iop_req_opcode,
    iop_req_addr,
    iop_req_txn,
    iop_req_wdata,
    iop_req_wstrb,
    xbar_req_grant,
    xbar_rspd_valid,
    bank_rspd_opcode,
    bank_rspd_status,
    bank_rspd_txn,
    bank_rspd_half,
    bank_rspd_last,
    bank_rspd_data,
    xbar_rspc_valid,
    bank_rspc_opcode,
    bank_rspc_status,
    bank_rspc_txn,
    iop_rsp_free
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, each unit uses a few
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RD_SLOTS_PER_BANK = (BANKS > 1) ? 32 : 64;  // the slot is the 6-bit txn
  localparam integer RD_SLOTS = RD_SLOTS_PER_BANK * BANKS;
  localparam integer RD_BURSTS = 64;
  localparam integer RD_SLOT_W = $clog2(RD_SLOTS_PER_BANK);
  localparam integer WR_SLOTS = 16;  // fixed inside cl2_io_wr
  localparam integer WR_SLOT_W = $clog2(WR_SLOTS / BANKS);
  localparam integer BURST_W = 3;
  localparam integer AXI_LEN_W = 8;
  localparam integer AXI_SIZE_W = 3;
  localparam integer AXI_BURST_W = 2;
  localparam integer AXI_CACHE_W = 4;
  localparam integer AXI_PROT_W = 3;
  localparam integer AXI_RESP_W = 2;
  localparam integer STRB_W = CL2_BEAT_W / 8;
  localparam integer ADDR_Q_W = CL2_IO_ID_W + CL2_PA_W + AXI_LEN_W + AXI_SIZE_W + AXI_BURST_W;
  localparam integer W_Q_W = CL2_BEAT_W + STRB_W;
  localparam integer QUEUE_DEPTH = 2;
  localparam integer QUEUE_COUNT_W = 2;
  localparam integer FREE_W = 2;  // response slots owed to a bank

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire ctl_init_done;

  input wire io_axi_awvalid;
  output wire io_axi_awready;
  input wire [CL2_IO_ID_W-1:0] io_axi_awid;
  input wire [CL2_PA_W-1:0] io_axi_awaddr;
  input wire [AXI_LEN_W-1:0] io_axi_awlen;
  input wire [AXI_SIZE_W-1:0] io_axi_awsize;
  input wire [AXI_BURST_W-1:0] io_axi_awburst;
  /* verilator lint_off UNUSEDSIGNAL */  // exclusives are plain accesses, attributes are not used
  input wire io_axi_awlock;
  input wire [AXI_CACHE_W-1:0] io_axi_awcache;
  input wire [AXI_PROT_W-1:0] io_axi_awprot;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire io_axi_wvalid;
  output wire io_axi_wready;
  input wire [CL2_BEAT_W-1:0] io_axi_wdata;
  input wire [STRB_W-1:0] io_axi_wstrb;
  /* verilator lint_off UNUSEDSIGNAL */  // bursts end by AWLEN
  input wire io_axi_wlast;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire io_axi_bvalid;
  input wire io_axi_bready;
  output wire [CL2_IO_ID_W-1:0] io_axi_bid;
  output wire [AXI_RESP_W-1:0] io_axi_bresp;
  input wire io_axi_arvalid;
  output wire io_axi_arready;
  input wire [CL2_IO_ID_W-1:0] io_axi_arid;
  input wire [CL2_PA_W-1:0] io_axi_araddr;
  input wire [AXI_LEN_W-1:0] io_axi_arlen;
  input wire [AXI_SIZE_W-1:0] io_axi_arsize;
  input wire [AXI_BURST_W-1:0] io_axi_arburst;
  /* verilator lint_off UNUSEDSIGNAL */  // exclusives are plain accesses, attributes are not used
  input wire io_axi_arlock;
  input wire [AXI_CACHE_W-1:0] io_axi_arcache;
  input wire [AXI_PROT_W-1:0] io_axi_arprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire io_axi_rvalid;
  input wire io_axi_rready;
  output wire [CL2_IO_ID_W-1:0] io_axi_rid;
  output wire [CL2_BEAT_W-1:0] io_axi_rdata;
  output wire [AXI_RESP_W-1:0] io_axi_rresp;
  output wire io_axi_rlast;

  // REQUEST HEADS TO THE CROSSBAR
  output reg [BANKS-1:0] iop_req_valid;
  output reg [BANKS*CL2_BOP_W-1:0] iop_req_opcode;
  output reg [BANKS*CL2_PA_W-1:0] iop_req_addr;
  output reg [BANKS*CL2_TXN_W-1:0] iop_req_txn;
  output wire [BANKS*CL2_LINE_W-1:0] iop_req_wdata;
  output reg [BANKS*CL2_STRB_W-1:0] iop_req_wstrb;
  input wire [BANKS-1:0] xbar_req_grant;

  // RESPONSES FROM THE BANKS
  input wire [BANKS-1:0] xbar_rspd_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the port of a response gives its kind
  input wire [BANKS*CL2_RSP_OP_W-1:0] bank_rspd_opcode;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BANKS*CL2_STATUS_W-1:0] bank_rspd_status;
  input wire [BANKS*CL2_TXN_W-1:0] bank_rspd_txn;
  input wire [BANKS-1:0] bank_rspd_half;
  input wire [BANKS-1:0] bank_rspd_last;
  input wire [BANKS*CL2_BEAT_W-1:0] bank_rspd_data;
  input wire [BANKS-1:0] xbar_rspc_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the port of a response gives its kind
  input wire [BANKS*CL2_RSP_OP_W-1:0] bank_rspc_opcode;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BANKS*CL2_STATUS_W-1:0] bank_rspc_status;
  input wire [BANKS*CL2_TXN_W-1:0] bank_rspc_txn;
  output reg [BANKS-1:0] iop_rsp_free;

  // OPEN AFTER INIT
  // A local flop, so the readies are low in reset whatever drives
  // ctl_init_done.
  reg open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= ctl_init_done;
    end
  end

  // INPUT QUEUES
  wire ar_hold;
  wire ar_ready;
  wire ar_in_take;
  wire ar_queued;
  wire ar_direct;
  wire ar_valid;
  wire ar_pop;
  wire [ADDR_Q_W-1:0] ar_in_entry;
  wire [ADDR_Q_W-1:0] ar_queue_entry;
  wire [ADDR_Q_W-1:0] ar_entry;
  wire [CL2_IO_ID_W-1:0] ar_id;
  wire [CL2_PA_W-1:0] ar_addr;
  wire [AXI_LEN_W-1:0] ar_len;
  wire [AXI_SIZE_W-1:0] ar_size;
  wire [AXI_BURST_W-1:0] ar_burst;
  wire aw_ready;
  wire aw_valid;
  wire aw_pop;
  wire [ADDR_Q_W-1:0] aw_entry;
  wire [CL2_IO_ID_W-1:0] aw_id;
  wire [CL2_PA_W-1:0] aw_addr;
  wire [AXI_LEN_W-1:0] aw_len;
  wire [AXI_SIZE_W-1:0] aw_size;
  wire [AXI_BURST_W-1:0] aw_burst;
  wire w_ready;
  wire w_valid;
  wire w_pop;
  wire [W_Q_W-1:0] w_entry;
  wire [CL2_BEAT_W-1:0] w_data;
  wire [STRB_W-1:0] w_strb;
  /* verilator lint_off UNUSEDSIGNAL */  // queue fill is not needed
  wire [QUEUE_COUNT_W-1:0] ar_count;
  wire [QUEUE_COUNT_W-1:0] aw_count;
  wire [QUEUE_COUNT_W-1:0] w_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign io_axi_arready = ar_ready && open_q && !ar_hold;
  assign ar_in_take = io_axi_arvalid && io_axi_arready;
  assign ar_in_entry = {io_axi_arid, io_axi_araddr, io_axi_arlen, io_axi_arsize, io_axi_arburst};

  // An AR that finds its queue empty is offered to the read half in its
  // handshake cycle and queued only if it is not taken. The cycle saved
  // lets two lines waiting for one bank keep that bank busy.
  assign ar_direct = !ar_queued;
  assign ar_valid = ar_queued || ar_in_take;
  assign ar_entry = ar_queued ? ar_queue_entry : ar_in_entry;
  assign io_axi_awready = aw_ready && open_q;
  assign io_axi_wready = w_ready && open_q;

  cl2_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(ADDR_Q_W)
  ) u_ar_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_in_take && !(ar_direct && ar_pop)),
      .in_ready (ar_ready),
      .in_data  (ar_in_entry),
      .out_valid(ar_queued),
      .out_ready(ar_pop && ar_queued),
      .out_data (ar_queue_entry),
      .count    (ar_count)
  );

  cl2_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(ADDR_Q_W)
  ) u_aw_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (io_axi_awvalid && open_q),
      .in_ready (aw_ready),
      .in_data  ({io_axi_awid, io_axi_awaddr, io_axi_awlen, io_axi_awsize, io_axi_awburst}),
      .out_valid(aw_valid),
      .out_ready(aw_pop),
      .out_data (aw_entry),
      .count    (aw_count)
  );

  cl2_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(W_Q_W)
  ) u_w_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (io_axi_wvalid && open_q),
      .in_ready (w_ready),
      .in_data  ({io_axi_wdata, io_axi_wstrb}),
      .out_valid(w_valid),
      .out_ready(w_pop),
      .out_data (w_entry),
      .count    (w_count)
  );

  assign {ar_id, ar_addr, ar_len, ar_size, ar_burst} = ar_entry;
  assign {aw_id, aw_addr, aw_len, aw_size, aw_burst} = aw_entry;
  assign {w_data, w_strb} = w_entry;

  // READ AND WRITE HALVES
  reg [BANKS*RD_SLOT_W-1:0] head_rd_slot;
  reg [BANKS*WR_SLOT_W-1:0] head_wr_slot;
  reg [BANKS-1:0] head_write;
  wire [BANKS-1:0] rd_issue;
  wire [BANKS-1:0] rd_cand_valid;
  wire [BANKS*RD_SLOT_W-1:0] rd_cand_slot;
  wire [BANKS*CL2_PA_W-1:0] rd_head_addr;
  wire [BANKS-1:0] wr_issue;
  wire [BANKS-1:0] wr_cand_valid;
  wire [BANKS*WR_SLOT_W-1:0] wr_cand_slot;
  wire [BANKS-1:0] wr_head_full;
  wire [BANKS*CL2_PA_W-1:0] wr_head_addr;
  wire [BANKS*BURST_W-1:0] wr_head_burst;
  wire [BANKS*CL2_STRB_W-1:0] wr_head_strb;
  reg [BANKS-1:0] prefer_write;
  reg [BANKS-1:0] pick_write;
  reg [BANKS-1:0] pick_any;
  reg [BANKS-1:0] head_load;

  assign rd_issue = xbar_req_grant & iop_req_valid & ~head_write;
  assign wr_issue = xbar_req_grant & iop_req_valid & head_write;

  cl2_io_rd #(
      .BANKS (BANKS),
      .SETS  (SETS),
      .SLOTS (RD_SLOTS),
      .BURSTS(RD_BURSTS)
  ) u_rd (
      .clk             (clk),
      .rst_n           (rst_n),
      .ar_in_take      (ar_in_take),
      .ar_in_line      (io_axi_araddr[CL2_PA_W-1:CL2_OFFSET_W]),
      .ar_hold         (ar_hold),
      .ar_valid        (ar_valid),
      .ar_id           (ar_id),
      .ar_addr         (ar_addr),
      .ar_len          (ar_len),
      .ar_size         (ar_size),
      .ar_burst        (ar_burst),
      .ar_pop          (ar_pop),
      .head_slot       (head_rd_slot),
      .rd_head         (iop_req_valid & ~head_write),
      .rd_issue        (rd_issue),
      .rd_cand_valid   (rd_cand_valid),
      .rd_cand_slot    (rd_cand_slot),
      .rd_head_addr    (rd_head_addr),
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

  cl2_io_wr #(
      .BANKS(BANKS),
      .SETS (SETS)
  ) u_wr (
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
      .w_data          (w_data),
      .w_strb          (w_strb),
      .w_pop           (w_pop),
      .head_slot       (head_wr_slot),
      .wr_head         (iop_req_valid & head_write),
      .wr_load         (head_load & pick_write),
      .wr_issue        (wr_issue),
      .wr_cand_valid   (wr_cand_valid),
      .wr_cand_slot    (wr_cand_slot),
      .wr_head_full    (wr_head_full),
      .wr_head_addr    (wr_head_addr),
      .wr_head_burst   (wr_head_burst),
      .wr_head_data    (iop_req_wdata),
      .wr_head_strb    (wr_head_strb),
      .xbar_rspc_valid (xbar_rspc_valid),
      .bank_rspc_status(bank_rspc_status),
      .bank_rspc_txn   (bank_rspc_txn),
      .io_axi_bvalid   (io_axi_bvalid),
      .io_axi_bready   (io_axi_bready),
      .io_axi_bid      (io_axi_bid),
      .io_axi_bresp    (io_axi_bresp)
  );

  // HEAD PER BANK
  // A head stays until it is granted. A new head alternates between reads
  // and writes when both wait.

  always @(*) begin : head_pick
    integer b;

    for (b = 0; b < BANKS; b = b + 1) begin
      pick_write[b] = wr_cand_valid[b] && (!rd_cand_valid[b] || prefer_write[b]);
      pick_any[b]   = wr_cand_valid[b] || rd_cand_valid[b];
      head_load[b]  = !iop_req_valid[b] || xbar_req_grant[b];
    end
  end

  always @(posedge clk or negedge rst_n) begin : head_state
    integer b;

    if (!rst_n) begin
      iop_req_valid <= {BANKS{1'b0}};
      head_write    <= {BANKS{1'b0}};
      head_rd_slot  <= {(BANKS * RD_SLOT_W) {1'b0}};
      head_wr_slot  <= {(BANKS * WR_SLOT_W) {1'b0}};
      prefer_write  <= {BANKS{1'b0}};
    end else begin
      for (b = 0; b < BANKS; b = b + 1) begin
        if (head_load[b]) begin
          iop_req_valid[b] <= pick_any[b];
          head_write[b] <= pick_write[b];
          head_rd_slot[b*RD_SLOT_W+:RD_SLOT_W] <= rd_cand_slot[b*RD_SLOT_W+:RD_SLOT_W];
          head_wr_slot[b*WR_SLOT_W+:WR_SLOT_W] <= wr_cand_slot[b*WR_SLOT_W+:WR_SLOT_W];
        end
        if (iop_req_valid[b] && xbar_req_grant[b]) begin
          prefer_write[b] <= !head_write[b];
        end
      end
    end
  end

  // HEAD PAYLOAD
  always @(*) begin : head_payload
    integer b;

    for (b = 0; b < BANKS; b = b + 1) begin
      if (head_write[b]) begin
        iop_req_opcode[b*CL2_BOP_W+:CL2_BOP_W] = wr_head_full[b] ? CL2_BOP_IO_WRITE
            : CL2_BOP_IO_MERGE;
        iop_req_addr[b*CL2_PA_W+:CL2_PA_W] = wr_head_addr[b*CL2_PA_W+:CL2_PA_W];
        iop_req_txn[b*CL2_TXN_W+:CL2_TXN_W] = {
          {(CL2_TXN_W - BURST_W) {1'b0}}, wr_head_burst[b*BURST_W+:BURST_W]
        };
        iop_req_wstrb[b*CL2_STRB_W+:CL2_STRB_W] = wr_head_strb[b*CL2_STRB_W+:CL2_STRB_W];
      end else begin
        iop_req_opcode[b*CL2_BOP_W+:CL2_BOP_W] = CL2_BOP_IO_READ;
        iop_req_addr[b*CL2_PA_W+:CL2_PA_W] = rd_head_addr[b*CL2_PA_W+:CL2_PA_W];
        iop_req_txn[b*CL2_TXN_W+:CL2_TXN_W] = {CL2_TXN_W{1'b0}};
        iop_req_txn[b*CL2_TXN_W+:RD_SLOT_W] = head_rd_slot[b*RD_SLOT_W+:RD_SLOT_W];
        iop_req_wstrb[b*CL2_STRB_W+:CL2_STRB_W] = {CL2_STRB_W{1'b0}};
      end
    end
  end

  // RESPONSE SLOTS
  // Every response is taken in the cycle it arrives. A bank can finish a
  // data message and a control message in one cycle, so frees owed to a bank
  // are counted and handed back one per cycle.
  reg [BANKS*FREE_W-1:0] free_owed;

  always @(posedge clk or negedge rst_n) begin : response_free
    integer b;
    reg [FREE_W:0] owed;

    if (!rst_n) begin
      free_owed    <= {(BANKS * FREE_W) {1'b0}};
      iop_rsp_free <= {BANKS{1'b0}};
    end else begin
      for (b = 0; b < BANKS; b = b + 1) begin
        owed = {1'b0, free_owed[b*FREE_W+:FREE_W]}
            + {{FREE_W{1'b0}}, xbar_rspd_valid[b] && bank_rspd_last[b]}
            + {{FREE_W{1'b0}}, xbar_rspc_valid[b]};
        iop_rsp_free[b] <= owed != {(FREE_W + 1) {1'b0}};
        if (owed != {(FREE_W + 1) {1'b0}}) begin
          owed = owed - 1'b1;
        end
        free_owed[b*FREE_W+:FREE_W] <= owed[FREE_W-1:0];
      end
    end
  end

endmodule
