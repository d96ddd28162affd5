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
  output wire [BANKS-1:0] iop_req_valid;
  output wire [BANKS*CL2_BOP_W-1:0] iop_req_opcode;
  output wire [BANKS*CL2_PA_W-1:0] iop_req_addr;
  output wire [BANKS*CL2_TXN_W-1:0] iop_req_txn;
  output wire [BANKS*CL2_LINE_W-1:0] iop_req_wdata;
  output wire [BANKS*CL2_STRB_W-1:0] iop_req_wstrb;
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
  output wire [BANKS-1:0] iop_rsp_free;

  // WIRES BETWEEN THE UNITS
  wire ar_hold;
  wire ar_in_take;
  wire ar_valid;
  wire ar_pop;
  wire [CL2_IO_ID_W-1:0] ar_id;
  wire [CL2_PA_W-1:0] ar_addr;
  wire [AXI_LEN_W-1:0] ar_len;
  wire [AXI_SIZE_W-1:0] ar_size;
  wire [AXI_BURST_W-1:0] ar_burst;
  wire aw_valid;
  wire aw_pop;
  wire [CL2_IO_ID_W-1:0] aw_id;
  wire [CL2_PA_W-1:0] aw_addr;
  wire [AXI_LEN_W-1:0] aw_len;
  wire [AXI_SIZE_W-1:0] aw_size;
  wire [AXI_BURST_W-1:0] aw_burst;
  wire w_valid;
  wire w_pop;
  wire [CL2_BEAT_W-1:0] w_data;
  wire [STRB_W-1:0] w_strb;
  wire [BANKS*RD_SLOT_W-1:0] head_rd_slot;
  wire [BANKS*WR_SLOT_W-1:0] head_wr_slot;
  wire [BANKS-1:0] rd_head;
  wire [BANKS-1:0] rd_issue;
  wire [BANKS-1:0] rd_cand_valid;
  wire [BANKS*RD_SLOT_W-1:0] rd_cand_slot;
  wire [BANKS*CL2_PA_W-1:0] rd_head_addr;
  wire [BANKS-1:0] wr_head;
  wire [BANKS-1:0] wr_load;
  wire [BANKS-1:0] wr_issue;
  wire [BANKS-1:0] wr_cand_valid;
  wire [BANKS*WR_SLOT_W-1:0] wr_cand_slot;
  wire [BANKS-1:0] wr_head_full;
  wire [BANKS*CL2_PA_W-1:0] wr_head_addr;
  wire [BANKS*BURST_W-1:0] wr_head_burst;
  wire [BANKS*CL2_STRB_W-1:0] wr_head_strb;

  // INPUT QUEUES
  cl2_io_queue u_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctl_init_done (ctl_init_done),
      .io_axi_awvalid(io_axi_awvalid),
      .io_axi_awready(io_axi_awready),
      .io_axi_awid   (io_axi_awid),
      .io_axi_awaddr (io_axi_awaddr),
      .io_axi_awlen  (io_axi_awlen),
      .io_axi_awsize (io_axi_awsize),
      .io_axi_awburst(io_axi_awburst),
      .io_axi_wvalid (io_axi_wvalid),
      .io_axi_wready (io_axi_wready),
      .io_axi_wdata  (io_axi_wdata),
      .io_axi_wstrb  (io_axi_wstrb),
      .io_axi_arvalid(io_axi_arvalid),
      .io_axi_arready(io_axi_arready),
      .io_axi_arid   (io_axi_arid),
      .io_axi_araddr (io_axi_araddr),
      .io_axi_arlen  (io_axi_arlen),
      .io_axi_arsize (io_axi_arsize),
      .io_axi_arburst(io_axi_arburst),
      .ar_hold       (ar_hold),
      .ar_in_take    (ar_in_take),
      .ar_valid      (ar_valid),
      .ar_id         (ar_id),
      .ar_addr       (ar_addr),
      .ar_len        (ar_len),
      .ar_size       (ar_size),
      .ar_burst      (ar_burst),
      .ar_pop        (ar_pop),
      .aw_valid      (aw_valid),
      .aw_id         (aw_id),
      .aw_addr       (aw_addr),
      .aw_len        (aw_len),
      .aw_size       (aw_size),
      .aw_burst      (aw_burst),
      .aw_pop        (aw_pop),
      .w_valid       (w_valid),
      .w_data        (w_data),
      .w_strb        (w_strb),
      .w_pop         (w_pop)
  );

  // READ HALF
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
      .rd_head         (rd_head),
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

  // WRITE HALF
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
      .wr_head         (wr_head),
      .wr_load         (wr_load),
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

  // REQUEST HEADS
  cl2_io_head #(
      .BANKS    (BANKS),
      .RD_SLOT_W(RD_SLOT_W),
      .WR_SLOT_W(WR_SLOT_W)
  ) u_head (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_cand_valid (rd_cand_valid),
      .rd_cand_slot  (rd_cand_slot),
      .rd_head_addr  (rd_head_addr),
      .wr_cand_valid (wr_cand_valid),
      .wr_cand_slot  (wr_cand_slot),
      .wr_head_full  (wr_head_full),
      .wr_head_addr  (wr_head_addr),
      .wr_head_burst (wr_head_burst),
      .wr_head_strb  (wr_head_strb),
      .head_rd_slot  (head_rd_slot),
      .head_wr_slot  (head_wr_slot),
      .rd_head       (rd_head),
      .rd_issue      (rd_issue),
      .wr_head       (wr_head),
      .wr_load       (wr_load),
      .wr_issue      (wr_issue),
      .iop_req_valid (iop_req_valid),
      .iop_req_opcode(iop_req_opcode),
      .iop_req_addr  (iop_req_addr),
      .iop_req_txn   (iop_req_txn),
      .iop_req_wstrb (iop_req_wstrb),
      .xbar_req_grant(xbar_req_grant)
  );

  // RESPONSE SLOTS
  cl2_io_free #(
      .BANKS(BANKS)
  ) u_free (
      .clk            (clk),
      .rst_n          (rst_n),
      .xbar_rspd_valid(xbar_rspd_valid),
      .bank_rspd_last (bank_rspd_last),
      .xbar_rspc_valid(xbar_rspc_valid),
      .iop_rsp_free   (iop_rsp_free)
  );

endmodule
