// Chalcocite-L2 shared cache for eight cores.
module cl2_top #(
    parameter integer BANKS        = 4,
    parameter integer SETS         = 512,
    parameter integer HAS_PREFETCH = 1,
    parameter integer HAS_ATOMICS  = 1,
    parameter integer HAS_IO       = 1,
    parameter integer HAS_ECC      = 1,
    parameter integer HAS_COUNTERS = 1
) (
    clk,
    rst_n,
    irq,
    core_link_core_ready,
    core_link_l2_ready,
    core_req_valid,
    core_req_opcode,
    core_req_addr,
    core_req_txn,
    core_req_amo_op,
    core_req_amo_size,
    core_req_amo_data,
    core_req_credit,
    core_snp_valid,
    core_snp_opcode,
    core_snp_addr,
    core_snp_stag,
    core_snp_credit,
    core_srsp_valid,
    core_srsp_opcode,
    core_srsp_addr,
    core_srsp_stag,
    core_srsp_txn,
    core_srsp_last,
    core_srsp_data,
    core_srsp_credit,
    core_rsp_valid,
    core_rsp_opcode,
    core_rsp_status,
    core_rsp_txn,
    core_rsp_ctag,
    core_rsp_half,
    core_rsp_last,
    core_rsp_data,
    core_rsp_credit,
    core_ack_valid,
    core_ack_ctag,
    core_ack_credit,
    mem_axi_awvalid,
    mem_axi_awready,
    mem_axi_awid,
    mem_axi_awaddr,
    mem_axi_awlen,
    mem_axi_awsize,
    mem_axi_awburst,
    mem_axi_awcache,
    mem_axi_awprot,
    mem_axi_wvalid,
    mem_axi_wready,
    mem_axi_wdata,
    mem_axi_wstrb,
    mem_axi_wlast,
    mem_axi_bvalid,
    mem_axi_bready,
    mem_axi_bid,
    mem_axi_bresp,
    mem_axi_arvalid,
    mem_axi_arready,
    mem_axi_arid,
    mem_axi_araddr,
    mem_axi_arlen,
    mem_axi_arsize,
    mem_axi_arburst,
    mem_axi_arcache,
    mem_axi_arprot,
    mem_axi_rvalid,
    mem_axi_rready,
    mem_axi_rid,
    mem_axi_rdata,
    mem_axi_rresp,
    mem_axi_rlast,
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
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_prdata,
    apb_pready,
    apb_pslverr
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, each unit uses a few
  /* verilator lint_off UNUSEDSIGNAL */  // the geometry functions each use one field
  `include "cl2_defs.vh"
  `include "cl2_geom.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  // CONSTANTS
  localparam integer N = CL2_NCORE;
  localparam integer P = 2;  // AXI master ports
  localparam integer NSRC = CL2_NSRC;
  localparam integer NREQ = N + 1;  // cores and the I/O port, granted and answered by source
  localparam integer POOL = CL2_REQ_CREDITS;
  localparam integer POOL_W = 2;
  localparam integer PORT_BANKS = (BANKS == 4) ? 2 : 1;
  localparam integer PORTS_USED = (BANKS == 1) ? 1 : 2;
  localparam integer MASK_W = (CL2_NCORE + 1) * CL2_WAYS;
  localparam integer AXI_LEN_W = 8;
  localparam integer AXI_SIZE_W = 3;
  localparam integer AXI_BURST_W = 2;
  localparam integer AXI_CACHE_W = 4;
  localparam integer AXI_PROT_W = 3;
  localparam integer AXI_RESP_W = 2;
  localparam integer APB_PROT_W = 3;
  localparam integer STRB_W = CL2_BEAT_W / 8;
  localparam integer ID_W = CL2_AXI_ID_W;
  localparam integer BEAT_W = CL2_BEAT_W;
  localparam integer ERR_PORTS = 4;  // error ports per bank
  localparam integer PF_DEGREE_W = 3;
  localparam integer PF_DISTANCE_W = 4;
  localparam integer USED_W = CL2_MSHR_W + 1;  // MSHR count and threshold

  // CLOCK, RESET, INTERRUPT
  input wire clk;
  input wire rst_n;
  output wire irq;

  // LINK READINESS
  input wire [N-1:0] core_link_core_ready;
  output wire [N-1:0] core_link_l2_ready;

  // REQ
  input wire [N-1:0] core_req_valid;
  input wire [N*CL2_REQ_OP_W-1:0] core_req_opcode;
  input wire [N*CL2_PA_W-1:0] core_req_addr;
  input wire [N*CL2_TXN_W-1:0] core_req_txn;
  input wire [N*CL2_AMO_OP_W-1:0] core_req_amo_op;
  input wire [N-1:0] core_req_amo_size;
  input wire [N*CL2_AMO_W-1:0] core_req_amo_data;
  output wire [N-1:0] core_req_credit;

  // SNP
  output wire [N-1:0] core_snp_valid;
  output wire [N*CL2_SNP_OP_W-1:0] core_snp_opcode;
  output wire [N*CL2_LA_W-1:0] core_snp_addr;
  output wire [N*CL2_STAG_W-1:0] core_snp_stag;
  input wire [N-1:0] core_snp_credit;

  // SRSP
  input wire [N-1:0] core_srsp_valid;
  input wire [N*CL2_SRSP_OP_W-1:0] core_srsp_opcode;
  input wire [N*CL2_LA_W-1:0] core_srsp_addr;
  input wire [N*CL2_STAG_W-1:0] core_srsp_stag;
  input wire [N*CL2_TXN_W-1:0] core_srsp_txn;
  input wire [N-1:0] core_srsp_last;
  input wire [N*BEAT_W-1:0] core_srsp_data;
  output wire [N-1:0] core_srsp_credit;

  // RSP
  output wire [N-1:0] core_rsp_valid;
  output wire [N*CL2_RSP_OP_W-1:0] core_rsp_opcode;
  output wire [N*CL2_STATUS_W-1:0] core_rsp_status;
  output wire [N*CL2_TXN_W-1:0] core_rsp_txn;
  output wire [N*CL2_CTAG_W-1:0] core_rsp_ctag;
  output wire [N-1:0] core_rsp_half;
  output wire [N-1:0] core_rsp_last;
  output wire [N*BEAT_W-1:0] core_rsp_data;
  input wire [N-1:0] core_rsp_credit;

  // ACK
  input wire [N-1:0] core_ack_valid;
  input wire [N*CL2_CTAG_W-1:0] core_ack_ctag;
  output wire [N-1:0] core_ack_credit;

  // AXI4 MASTER PORTS
  output wire [P-1:0] mem_axi_awvalid;
  input wire [P-1:0] mem_axi_awready;
  output wire [P*ID_W-1:0] mem_axi_awid;
  output wire [P*CL2_PA_W-1:0] mem_axi_awaddr;
  output wire [P*AXI_LEN_W-1:0] mem_axi_awlen;
  output wire [P*AXI_SIZE_W-1:0] mem_axi_awsize;
  output wire [P*AXI_BURST_W-1:0] mem_axi_awburst;
  output wire [P*AXI_CACHE_W-1:0] mem_axi_awcache;
  output wire [P*AXI_PROT_W-1:0] mem_axi_awprot;
  output wire [P-1:0] mem_axi_wvalid;
  input wire [P-1:0] mem_axi_wready;
  output wire [P*BEAT_W-1:0] mem_axi_wdata;
  output wire [P*STRB_W-1:0] mem_axi_wstrb;
  output wire [P-1:0] mem_axi_wlast;
  input wire [P-1:0] mem_axi_bvalid;
  output wire [P-1:0] mem_axi_bready;
  input wire [P*ID_W-1:0] mem_axi_bid;
  input wire [P*AXI_RESP_W-1:0] mem_axi_bresp;
  output wire [P-1:0] mem_axi_arvalid;
  input wire [P-1:0] mem_axi_arready;
  output wire [P*ID_W-1:0] mem_axi_arid;
  output wire [P*CL2_PA_W-1:0] mem_axi_araddr;
  output wire [P*AXI_LEN_W-1:0] mem_axi_arlen;
  output wire [P*AXI_SIZE_W-1:0] mem_axi_arsize;
  output wire [P*AXI_BURST_W-1:0] mem_axi_arburst;
  output wire [P*AXI_CACHE_W-1:0] mem_axi_arcache;
  output wire [P*AXI_PROT_W-1:0] mem_axi_arprot;
  input wire [P-1:0] mem_axi_rvalid;
  output wire [P-1:0] mem_axi_rready;
  input wire [P*ID_W-1:0] mem_axi_rid;
  input wire [P*BEAT_W-1:0] mem_axi_rdata;
  input wire [P*AXI_RESP_W-1:0] mem_axi_rresp;
  input wire [P-1:0] mem_axi_rlast;

  // AXI4 I/O SLAVE PORT
  input wire io_axi_awvalid;
  output wire io_axi_awready;
  input wire [CL2_IO_ID_W-1:0] io_axi_awid;
  input wire [CL2_PA_W-1:0] io_axi_awaddr;
  input wire [AXI_LEN_W-1:0] io_axi_awlen;
  input wire [AXI_SIZE_W-1:0] io_axi_awsize;
  input wire [AXI_BURST_W-1:0] io_axi_awburst;
  input wire io_axi_awlock;
  input wire [AXI_CACHE_W-1:0] io_axi_awcache;
  input wire [AXI_PROT_W-1:0] io_axi_awprot;
  input wire io_axi_wvalid;
  output wire io_axi_wready;
  input wire [BEAT_W-1:0] io_axi_wdata;
  input wire [STRB_W-1:0] io_axi_wstrb;
  input wire io_axi_wlast;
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
  input wire io_axi_arlock;
  input wire [AXI_CACHE_W-1:0] io_axi_arcache;
  input wire [AXI_PROT_W-1:0] io_axi_arprot;
  output wire io_axi_rvalid;
  input wire io_axi_rready;
  output wire [CL2_IO_ID_W-1:0] io_axi_rid;
  output wire [BEAT_W-1:0] io_axi_rdata;
  output wire [AXI_RESP_W-1:0] io_axi_rresp;
  output wire io_axi_rlast;

  // APB4 SLAVE
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [CL2_APB_ADDR_W-1:0] apb_paddr;
  input wire [CL2_APB_DATA_W-1:0] apb_pwdata;
  input wire [CL2_APB_DATA_W/8-1:0] apb_pstrb;
  input wire [APB_PROT_W-1:0] apb_pprot;
  output wire [CL2_APB_DATA_W-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;

  // RESET AND CONTROL
  wire sys_rst_n;
  wire ctl_init_done;
  wire [MASK_W-1:0] ctl_part_mask;
  wire ctl_mask_write;
  wire [CL2_SCRUB_INTERVAL_W-1:0] ctl_scrub_interval;
  wire [N-1:0] ctl_pf_enable;
  wire [N*PF_DEGREE_W-1:0] ctl_pf_degree;
  wire [N*PF_DISTANCE_W-1:0] ctl_pf_distance;
  wire [USED_W-1:0] ctl_pf_threshold;

  // ADAPTERS TO CROSSBAR
  wire [N*BANKS-1:0] adp_req_valid;
  wire [N*BANKS*POOL_W-1:0] adp_req_head;
  wire [N*POOL-1:0] adp_req_alloc;
  wire [N*BANKS*CL2_REQ_OP_W-1:0] adp_req_opcode;
  wire [N*BANKS*CL2_PA_W-1:0] adp_req_addr;
  wire [N*BANKS*CL2_TXN_W-1:0] adp_req_txn;
  wire [N*BANKS*CL2_AMO_OP_W-1:0] adp_req_amo_op;
  wire [N*BANKS-1:0] adp_req_amo_size;
  wire [N*BANKS*CL2_AMO_W-1:0] adp_req_amo_data;
  wire [NREQ*BANKS-1:0] xbar_req_grant;
  wire [NREQ*BANKS-1:0] xbar_rspd_valid;
  wire [NREQ*BANKS-1:0] xbar_rspc_valid;
  wire [N*BANKS-1:0] adp_rsp_free;
  wire [N*BANKS-1:0] adp_wback_free;
  wire [N*BANKS-1:0] xbar_snp_valid;
  wire [N*BANKS-1:0] adp_snp_ready;
  wire [N-1:0] adp_srsp_valid;
  wire [N*CL2_BANK_ID_W-1:0] adp_srsp_bank;
  wire [N*CL2_SRSP_OP_W-1:0] adp_srsp_opcode;
  wire [N*CL2_LA_W-1:0] adp_srsp_addr;
  wire [N*CL2_STAG_W-1:0] adp_srsp_stag;
  wire [N*CL2_TXN_W-1:0] adp_srsp_txn;
  wire [N-1:0] adp_srsp_last;
  wire [N*BEAT_W-1:0] adp_srsp_data;
  wire [N-1:0] xbar_srsp_take;
  wire [N-1:0] adp_ack_valid;
  wire [N*CL2_CTAG_W-1:0] adp_ack_ctag;

  // I/O PORT AND PREFETCHER TO CROSSBAR
  wire [BANKS-1:0] iop_req_valid;
  wire [BANKS*CL2_BOP_W-1:0] iop_req_opcode;
  wire [BANKS*CL2_PA_W-1:0] iop_req_addr;
  wire [BANKS*CL2_TXN_W-1:0] iop_req_txn;
  wire [BANKS*CL2_LINE_W-1:0] iop_req_wdata;
  wire [BANKS*CL2_STRB_W-1:0] iop_req_wstrb;
  wire [BANKS-1:0] iop_rsp_free;
  wire [BANKS-1:0] pf_req_valid;
  wire [BANKS*CL2_BOP_W-1:0] pf_req_opcode;
  wire [BANKS*CL2_PA_W-1:0] pf_req_addr;
  wire [BANKS*CL2_CORE_W-1:0] pf_req_core;
  wire [BANKS-1:0] xbar_pf_grant;

  // CROSSBAR TO BANKS
  wire [BANKS-1:0] bank_req_open;
  wire [BANKS*NSRC-1:0] bank_src_ok;
  wire [BANKS-1:0] xbar_req_valid;
  wire [BANKS*CL2_SRC_W-1:0] xbar_req_src;
  wire [BANKS*CL2_BOP_W-1:0] xbar_req_bop;  // CL2_BOP_* per bank
  wire [BANKS*CL2_PA_W-1:0] xbar_req_addr;
  wire [BANKS*CL2_TXN_W-1:0] xbar_req_txn;
  wire [BANKS*CL2_AMO_OP_W-1:0] xbar_req_amo_op;
  wire [BANKS-1:0] xbar_req_amo_size;
  wire [BANKS*CL2_AMO_W-1:0] xbar_req_amo_data;
  wire [BANKS*CL2_LINE_W-1:0] xbar_req_wdata;
  wire [BANKS*CL2_STRB_W-1:0] xbar_req_wstrb;
  wire [BANKS-1:0] bank_rspd_valid;
  wire [BANKS*CL2_SRC_W-1:0] bank_rspd_dest;
  wire [BANKS*CL2_RSP_OP_W-1:0] bank_rspd_opcode;
  wire [BANKS*CL2_STATUS_W-1:0] bank_rspd_status;
  wire [BANKS*CL2_TXN_W-1:0] bank_rspd_txn;
  wire [BANKS*CL2_CTAG_W-1:0] bank_rspd_ctag;
  wire [BANKS-1:0] bank_rspd_half;
  wire [BANKS-1:0] bank_rspd_last;
  wire [BANKS*BEAT_W-1:0] bank_rspd_data;
  wire [BANKS-1:0] bank_rspc_valid;
  wire [BANKS*CL2_SRC_W-1:0] bank_rspc_dest;
  wire [BANKS*CL2_RSP_OP_W-1:0] bank_rspc_opcode;
  wire [BANKS*CL2_STATUS_W-1:0] bank_rspc_status;
  wire [BANKS*CL2_TXN_W-1:0] bank_rspc_txn;
  wire [BANKS*CL2_CTAG_W-1:0] bank_rspc_ctag;
  wire [BANKS*NSRC-1:0] xbar_rsp_free;
  wire [BANKS*N-1:0] xbar_wback_free;
  wire [BANKS-1:0] bank_snp_valid;
  wire [BANKS*CL2_CORE_W-1:0] bank_snp_core;
  wire [BANKS*CL2_SNP_OP_W-1:0] bank_snp_opcode;
  wire [BANKS*CL2_LA_W-1:0] bank_snp_addr;
  wire [BANKS*CL2_STAG_W-1:0] bank_snp_stag;
  wire [BANKS*N-1:0] xbar_snp_ready;
  wire [BANKS*N-1:0] bank_srsp_ready;
  wire [BANKS-1:0] xbar_srsp_valid;
  wire [BANKS*CL2_CORE_W-1:0] xbar_srsp_core;
  wire [BANKS*CL2_SRSP_OP_W-1:0] xbar_srsp_opcode;
  wire [BANKS*CL2_LA_W-1:0] xbar_srsp_addr;
  wire [BANKS*CL2_STAG_W-1:0] xbar_srsp_stag;
  wire [BANKS*CL2_TXN_W-1:0] xbar_srsp_txn;
  wire [BANKS-1:0] xbar_srsp_last;
  wire [BANKS*BEAT_W-1:0] xbar_srsp_data;
  wire [BANKS*N-1:0] xbar_ack_valid;
  wire [BANKS*N*CL2_TRACKER_W-1:0] xbar_ack_tracker;

  // BANKS TO AXI MASTERS
  wire [BANKS-1:0] bank_ar_valid;
  wire [BANKS*CL2_LA_W-1:0] bank_ar_line;
  wire [BANKS-1:0] bank_ar_half;
  wire [BANKS*CL2_MSHR_W-1:0] bank_ar_mshr;
  wire [BANKS-1:0] axm_ar_ready;
  wire [BANKS-1:0] axm_r_valid;
  wire [BANKS*CL2_MSHR_W-1:0] axm_r_mshr;
  wire [BANKS-1:0] axm_r_half;
  wire [BANKS-1:0] axm_r_last;
  wire [BANKS-1:0] axm_r_err;
  wire [BANKS-1:0] axm_r_dec;
  wire [BANKS*BEAT_W-1:0] axm_r_data;
  wire [BANKS-1:0] bank_aw_valid;
  wire [BANKS*CL2_LA_W-1:0] bank_aw_line;
  wire [BANKS-1:0] axm_aw_ready;
  wire [BANKS-1:0] bank_w_valid;
  wire [BANKS*BEAT_W-1:0] bank_w_data;
  wire [BANKS-1:0] bank_w_last;
  wire [BANKS-1:0] axm_w_ready;
  wire [P-1:0] axm_err_valid;
  wire [P*CL2_LA_W-1:0] axm_err_line;
  wire [P*CL2_BANK_ID_W-1:0] axm_err_bank;

  // BANKS TO REGISTERS
  wire [BANKS-1:0] bank_init_done;
  wire [BANKS*ERR_PORTS-1:0] err_port_valid;
  wire [BANKS*ERR_PORTS*CL2_ERR_TYPE_W-1:0] err_port_type;
  wire [BANKS*ERR_PORTS*CL2_LA_W-1:0] err_port_line;
  wire [BANKS*ERR_PORTS*CL2_SYNDROME_W-1:0] err_port_syndrome;
  wire [BANKS-1:0] bank_scrub_pass;
  wire [BANKS*CL2_PEV_N-1:0] bank_perf_event;

  // BANKS TO PREFETCHER
  wire [BANKS-1:0] bank_miss_valid;
  wire [BANKS*CL2_CORE_W-1:0] bank_miss_core;
  wire [BANKS*CL2_LA_W-1:0] bank_miss_line;
  wire [BANKS*USED_W-1:0] bank_mshr_used;

  // MAINTENANCE PORTS
  wire [BANKS-1:0] mnt_req_valid;
  wire [BANKS*CL2_MOP_W-1:0] mnt_req_op;
  wire [BANKS*CL2_LA_W-1:0] mnt_req_line;
  wire [BANKS*CL2_SET_W-1:0] mnt_req_set;
  wire [BANKS*CL2_WAY_W-1:0] mnt_req_way;
  wire [BANKS-1:0] bank_mnt_take;
  wire [BANKS-1:0] bank_mnt_done;
  wire [BANKS*CL2_STATUS_W-1:0] bank_mnt_status;

  // WRITE FENCES
  wire [BANKS-1:0] mnt_fence_open;
  wire [BANKS-1:0] mnt_fence_close;
  wire [CL2_LA_W-1:0] mnt_fence_line;
  wire [CL2_LA_W-1:0] mnt_fence_mask;
  wire [BANKS-1:0] axm_fence_done;
  wire [BANKS-1:0] axm_fence_err;

  // COUNTED EVENTS
  reg [N-1:0] top_req_event;
  reg [P-1:0] top_ar_event;
  reg [P-1:0] top_aw_event;

  genvar gc;
  genvar gb;
  genvar gp;

  // RESET SYNCHRONIZER
  cl2_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(sys_rst_n)
  );

  // CORE PORT ADAPTERS
  generate
    for (gc = 0; gc < N; gc = gc + 1) begin : g_core
      cl2_core_adapter #(
          .BANKS(BANKS),
          .SETS (SETS)
      ) u_adapter (
          .clk                 (clk),
          .rst_n               (sys_rst_n),
          .ctl_init_done       (ctl_init_done),
          .core_link_core_ready(core_link_core_ready[gc]),
          .core_link_l2_ready  (core_link_l2_ready[gc]),
          .core_req_valid      (core_req_valid[gc]),
          .core_req_opcode     (core_req_opcode[gc*CL2_REQ_OP_W+:CL2_REQ_OP_W]),
          .core_req_addr       (core_req_addr[gc*CL2_PA_W+:CL2_PA_W]),
          .core_req_txn        (core_req_txn[gc*CL2_TXN_W+:CL2_TXN_W]),
          .core_req_amo_op     (core_req_amo_op[gc*CL2_AMO_OP_W+:CL2_AMO_OP_W]),
          .core_req_amo_size   (core_req_amo_size[gc]),
          .core_req_amo_data   (core_req_amo_data[gc*CL2_AMO_W+:CL2_AMO_W]),
          .core_req_credit     (core_req_credit[gc]),
          .core_snp_valid      (core_snp_valid[gc]),
          .core_snp_opcode     (core_snp_opcode[gc*CL2_SNP_OP_W+:CL2_SNP_OP_W]),
          .core_snp_addr       (core_snp_addr[gc*CL2_LA_W+:CL2_LA_W]),
          .core_snp_stag       (core_snp_stag[gc*CL2_STAG_W+:CL2_STAG_W]),
          .core_snp_credit     (core_snp_credit[gc]),
          .core_srsp_valid     (core_srsp_valid[gc]),
          .core_srsp_opcode    (core_srsp_opcode[gc*CL2_SRSP_OP_W+:CL2_SRSP_OP_W]),
          .core_srsp_addr      (core_srsp_addr[gc*CL2_LA_W+:CL2_LA_W]),
          .core_srsp_stag      (core_srsp_stag[gc*CL2_STAG_W+:CL2_STAG_W]),
          .core_srsp_txn       (core_srsp_txn[gc*CL2_TXN_W+:CL2_TXN_W]),
          .core_srsp_last      (core_srsp_last[gc]),
          .core_srsp_data      (core_srsp_data[gc*BEAT_W+:BEAT_W]),
          .core_srsp_credit    (core_srsp_credit[gc]),
          .core_rsp_valid      (core_rsp_valid[gc]),
          .core_rsp_opcode     (core_rsp_opcode[gc*CL2_RSP_OP_W+:CL2_RSP_OP_W]),
          .core_rsp_status     (core_rsp_status[gc*CL2_STATUS_W+:CL2_STATUS_W]),
          .core_rsp_txn        (core_rsp_txn[gc*CL2_TXN_W+:CL2_TXN_W]),
          .core_rsp_ctag       (core_rsp_ctag[gc*CL2_CTAG_W+:CL2_CTAG_W]),
          .core_rsp_half       (core_rsp_half[gc]),
          .core_rsp_last       (core_rsp_last[gc]),
          .core_rsp_data       (core_rsp_data[gc*BEAT_W+:BEAT_W]),
          .core_rsp_credit     (core_rsp_credit[gc]),
          .core_ack_valid      (core_ack_valid[gc]),
          .core_ack_ctag       (core_ack_ctag[gc*CL2_CTAG_W+:CL2_CTAG_W]),
          .core_ack_credit     (core_ack_credit[gc]),
          .adp_req_valid       (adp_req_valid[gc*BANKS+:BANKS]),
          .adp_req_head        (adp_req_head[gc*BANKS*POOL_W+:BANKS*POOL_W]),
          .adp_req_alloc       (adp_req_alloc[gc*POOL+:POOL]),
          .adp_req_opcode      (adp_req_opcode[gc*BANKS*CL2_REQ_OP_W+:BANKS*CL2_REQ_OP_W]),
          .adp_req_addr        (adp_req_addr[gc*BANKS*CL2_PA_W+:BANKS*CL2_PA_W]),
          .adp_req_txn         (adp_req_txn[gc*BANKS*CL2_TXN_W+:BANKS*CL2_TXN_W]),
          .adp_req_amo_op      (adp_req_amo_op[gc*BANKS*CL2_AMO_OP_W+:BANKS*CL2_AMO_OP_W]),
          .adp_req_amo_size    (adp_req_amo_size[gc*BANKS+:BANKS]),
          .adp_req_amo_data    (adp_req_amo_data[gc*BANKS*CL2_AMO_W+:BANKS*CL2_AMO_W]),
          .xbar_req_grant      (xbar_req_grant[gc*BANKS+:BANKS]),
          .xbar_rspd_valid     (xbar_rspd_valid[gc*BANKS+:BANKS]),
          .bank_rspd_opcode    (bank_rspd_opcode),
          .bank_rspd_status    (bank_rspd_status),
          .bank_rspd_txn       (bank_rspd_txn),
          .bank_rspd_ctag      (bank_rspd_ctag),
          .bank_rspd_half      (bank_rspd_half),
          .bank_rspd_last      (bank_rspd_last),
          .bank_rspd_data      (bank_rspd_data),
          .xbar_rspc_valid     (xbar_rspc_valid[gc*BANKS+:BANKS]),
          .bank_rspc_opcode    (bank_rspc_opcode),
          .bank_rspc_status    (bank_rspc_status),
          .bank_rspc_txn       (bank_rspc_txn),
          .bank_rspc_ctag      (bank_rspc_ctag),
          .adp_rsp_free        (adp_rsp_free[gc*BANKS+:BANKS]),
          .adp_wback_free      (adp_wback_free[gc*BANKS+:BANKS]),
          .xbar_snp_valid      (xbar_snp_valid[gc*BANKS+:BANKS]),
          .bank_snp_opcode     (bank_snp_opcode),
          .bank_snp_addr       (bank_snp_addr),
          .bank_snp_stag       (bank_snp_stag),
          .adp_snp_ready       (adp_snp_ready[gc*BANKS+:BANKS]),
          .adp_srsp_valid      (adp_srsp_valid[gc]),
          .adp_srsp_bank       (adp_srsp_bank[gc*CL2_BANK_ID_W+:CL2_BANK_ID_W]),
          .adp_srsp_opcode     (adp_srsp_opcode[gc*CL2_SRSP_OP_W+:CL2_SRSP_OP_W]),
          .adp_srsp_addr       (adp_srsp_addr[gc*CL2_LA_W+:CL2_LA_W]),
          .adp_srsp_stag       (adp_srsp_stag[gc*CL2_STAG_W+:CL2_STAG_W]),
          .adp_srsp_txn        (adp_srsp_txn[gc*CL2_TXN_W+:CL2_TXN_W]),
          .adp_srsp_last       (adp_srsp_last[gc]),
          .adp_srsp_data       (adp_srsp_data[gc*BEAT_W+:BEAT_W]),
          .xbar_srsp_take      (xbar_srsp_take[gc]),
          .adp_ack_valid       (adp_ack_valid[gc]),
          .adp_ack_ctag        (adp_ack_ctag[gc*CL2_CTAG_W+:CL2_CTAG_W])
      );
    end
  endgenerate

  // CROSSBAR
  cl2_xbar #(
      .BANKS(BANKS)
  ) u_xbar (
      .clk              (clk),
      .rst_n            (sys_rst_n),
      .adp_req_valid    (adp_req_valid),
      .adp_req_head     (adp_req_head),
      .adp_req_alloc    (adp_req_alloc),
      .adp_req_opcode   (adp_req_opcode),
      .adp_req_addr     (adp_req_addr),
      .adp_req_txn      (adp_req_txn),
      .adp_req_amo_op   (adp_req_amo_op),
      .adp_req_amo_size (adp_req_amo_size),
      .adp_req_amo_data (adp_req_amo_data),
      .iop_req_valid    (iop_req_valid),
      .iop_req_opcode   (iop_req_opcode),
      .iop_req_addr     (iop_req_addr),
      .iop_req_txn      (iop_req_txn),
      .iop_req_wdata    (iop_req_wdata),
      .iop_req_wstrb    (iop_req_wstrb),
      .xbar_req_grant   (xbar_req_grant),
      .pf_req_valid     (pf_req_valid),
      .pf_req_opcode    (pf_req_opcode),
      .pf_req_addr      (pf_req_addr),
      .pf_req_core      (pf_req_core),
      .xbar_pf_grant    (xbar_pf_grant),
      .bank_req_open    (bank_req_open),
      .bank_src_ok      (bank_src_ok),
      .xbar_req_valid   (xbar_req_valid),
      .xbar_req_src     (xbar_req_src),
      .xbar_req_opcode  (xbar_req_bop),
      .xbar_req_addr    (xbar_req_addr),
      .xbar_req_txn     (xbar_req_txn),
      .xbar_req_amo_op  (xbar_req_amo_op),
      .xbar_req_amo_size(xbar_req_amo_size),
      .xbar_req_amo_data(xbar_req_amo_data),
      .xbar_req_wdata   (xbar_req_wdata),
      .xbar_req_wstrb   (xbar_req_wstrb),
      .bank_rspd_valid  (bank_rspd_valid),
      .bank_rspd_dest   (bank_rspd_dest),
      .xbar_rspd_valid  (xbar_rspd_valid),
      .bank_rspc_valid  (bank_rspc_valid),
      .bank_rspc_dest   (bank_rspc_dest),
      .xbar_rspc_valid  (xbar_rspc_valid),
      .adp_rsp_free     (adp_rsp_free),
      .adp_wback_free   (adp_wback_free),
      .iop_rsp_free     (iop_rsp_free),
      .xbar_rsp_free    (xbar_rsp_free),
      .xbar_wback_free  (xbar_wback_free),
      .bank_snp_valid   (bank_snp_valid),
      .bank_snp_core    (bank_snp_core),
      .adp_snp_ready    (adp_snp_ready),
      .xbar_snp_ready   (xbar_snp_ready),
      .xbar_snp_valid   (xbar_snp_valid),
      .adp_srsp_valid   (adp_srsp_valid),
      .adp_srsp_bank    (adp_srsp_bank),
      .adp_srsp_opcode  (adp_srsp_opcode),
      .adp_srsp_addr    (adp_srsp_addr),
      .adp_srsp_stag    (adp_srsp_stag),
      .adp_srsp_txn     (adp_srsp_txn),
      .adp_srsp_last    (adp_srsp_last),
      .adp_srsp_data    (adp_srsp_data),
      .xbar_srsp_take   (xbar_srsp_take),
      .bank_srsp_ready  (bank_srsp_ready),
      .xbar_srsp_valid  (xbar_srsp_valid),
      .xbar_srsp_core   (xbar_srsp_core),
      .xbar_srsp_opcode (xbar_srsp_opcode),
      .xbar_srsp_addr   (xbar_srsp_addr),
      .xbar_srsp_stag   (xbar_srsp_stag),
      .xbar_srsp_txn    (xbar_srsp_txn),
      .xbar_srsp_last   (xbar_srsp_last),
      .xbar_srsp_data   (xbar_srsp_data),
      .adp_ack_valid    (adp_ack_valid),
      .adp_ack_ctag     (adp_ack_ctag),
      .xbar_ack_valid   (xbar_ack_valid),
      .xbar_ack_tracker (xbar_ack_tracker)
  );

  // BANKS
  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_bank
      localparam [CL2_BANK_ID_W-1:0] BANK_NUMBER = gb;

      cl2_bank #(
          .BANKS      (BANKS),
          .SETS       (SETS),
          .HAS_ECC    (HAS_ECC),
          .HAS_ATOMICS(HAS_ATOMICS)
      ) u_bank (
          .clk               (clk),
          .rst_n             (sys_rst_n),
          .cfg_bank_id       (BANK_NUMBER),
          .bank_req_open     (bank_req_open[gb]),
          .bank_src_ok       (bank_src_ok[gb*NSRC+:NSRC]),
          .xbar_req_valid    (xbar_req_valid[gb]),
          .xbar_req_src      (xbar_req_src[gb*CL2_SRC_W+:CL2_SRC_W]),
          .xbar_req_opcode   (xbar_req_bop[gb*CL2_BOP_W+:CL2_BOP_W]),
          .xbar_req_addr     (xbar_req_addr[gb*CL2_PA_W+:CL2_PA_W]),
          .xbar_req_txn      (xbar_req_txn[gb*CL2_TXN_W+:CL2_TXN_W]),
          .xbar_req_amo_op   (xbar_req_amo_op[gb*CL2_AMO_OP_W+:CL2_AMO_OP_W]),
          .xbar_req_amo_size (xbar_req_amo_size[gb]),
          .xbar_req_amo_data (xbar_req_amo_data[gb*CL2_AMO_W+:CL2_AMO_W]),
          .xbar_req_wdata    (xbar_req_wdata[gb*CL2_LINE_W+:CL2_LINE_W]),
          .xbar_req_wstrb    (xbar_req_wstrb[gb*CL2_STRB_W+:CL2_STRB_W]),
          .bank_rspd_valid   (bank_rspd_valid[gb]),
          .bank_rspd_dest    (bank_rspd_dest[gb*CL2_SRC_W+:CL2_SRC_W]),
          .bank_rspd_opcode  (bank_rspd_opcode[gb*CL2_RSP_OP_W+:CL2_RSP_OP_W]),
          .bank_rspd_status  (bank_rspd_status[gb*CL2_STATUS_W+:CL2_STATUS_W]),
          .bank_rspd_txn     (bank_rspd_txn[gb*CL2_TXN_W+:CL2_TXN_W]),
          .bank_rspd_ctag    (bank_rspd_ctag[gb*CL2_CTAG_W+:CL2_CTAG_W]),
          .bank_rspd_half    (bank_rspd_half[gb]),
          .bank_rspd_last    (bank_rspd_last[gb]),
          .bank_rspd_data    (bank_rspd_data[gb*BEAT_W+:BEAT_W]),
          .bank_rspc_valid   (bank_rspc_valid[gb]),
          .bank_rspc_dest    (bank_rspc_dest[gb*CL2_SRC_W+:CL2_SRC_W]),
          .bank_rspc_opcode  (bank_rspc_opcode[gb*CL2_RSP_OP_W+:CL2_RSP_OP_W]),
          .bank_rspc_status  (bank_rspc_status[gb*CL2_STATUS_W+:CL2_STATUS_W]),
          .bank_rspc_txn     (bank_rspc_txn[gb*CL2_TXN_W+:CL2_TXN_W]),
          .bank_rspc_ctag    (bank_rspc_ctag[gb*CL2_CTAG_W+:CL2_CTAG_W]),
          .xbar_rsp_free     (xbar_rsp_free[gb*NSRC+:NSRC]),
          .xbar_wback_free   (xbar_wback_free[gb*N+:N]),
          .bank_snp_valid    (bank_snp_valid[gb]),
          .bank_snp_core     (bank_snp_core[gb*CL2_CORE_W+:CL2_CORE_W]),
          .bank_snp_opcode   (bank_snp_opcode[gb*CL2_SNP_OP_W+:CL2_SNP_OP_W]),
          .bank_snp_addr     (bank_snp_addr[gb*CL2_LA_W+:CL2_LA_W]),
          .bank_snp_stag     (bank_snp_stag[gb*CL2_STAG_W+:CL2_STAG_W]),
          .xbar_snp_ready    (xbar_snp_ready[gb*N+:N]),
          .bank_srsp_ready   (bank_srsp_ready[gb*N+:N]),
          .xbar_srsp_valid   (xbar_srsp_valid[gb]),
          .xbar_srsp_core    (xbar_srsp_core[gb*CL2_CORE_W+:CL2_CORE_W]),
          .xbar_srsp_opcode  (xbar_srsp_opcode[gb*CL2_SRSP_OP_W+:CL2_SRSP_OP_W]),
          .xbar_srsp_addr    (xbar_srsp_addr[gb*CL2_LA_W+:CL2_LA_W]),
          .xbar_srsp_stag    (xbar_srsp_stag[gb*CL2_STAG_W+:CL2_STAG_W]),
          .xbar_srsp_txn     (xbar_srsp_txn[gb*CL2_TXN_W+:CL2_TXN_W]),
          .xbar_srsp_last    (xbar_srsp_last[gb]),
          .xbar_srsp_data    (xbar_srsp_data[gb*BEAT_W+:BEAT_W]),
          .xbar_ack_valid    (xbar_ack_valid[gb*N+:N]),
          .xbar_ack_tracker  (xbar_ack_tracker[gb*N*CL2_TRACKER_W+:N*CL2_TRACKER_W]),
          .bank_ar_valid     (bank_ar_valid[gb]),
          .bank_ar_line      (bank_ar_line[gb*CL2_LA_W+:CL2_LA_W]),
          .bank_ar_half      (bank_ar_half[gb]),
          .bank_ar_mshr      (bank_ar_mshr[gb*CL2_MSHR_W+:CL2_MSHR_W]),
          .axm_ar_ready      (axm_ar_ready[gb]),
          .axm_r_valid       (axm_r_valid[gb]),
          .axm_r_mshr        (axm_r_mshr[gb*CL2_MSHR_W+:CL2_MSHR_W]),
          .axm_r_half        (axm_r_half[gb]),
          .axm_r_last        (axm_r_last[gb]),
          .axm_r_err         (axm_r_err[gb]),
          .axm_r_dec         (axm_r_dec[gb]),
          .axm_r_data        (axm_r_data[gb*BEAT_W+:BEAT_W]),
          .bank_aw_valid     (bank_aw_valid[gb]),
          .bank_aw_line      (bank_aw_line[gb*CL2_LA_W+:CL2_LA_W]),
          .axm_aw_ready      (axm_aw_ready[gb]),
          .bank_w_valid      (bank_w_valid[gb]),
          .bank_w_data       (bank_w_data[gb*BEAT_W+:BEAT_W]),
          .bank_w_last       (bank_w_last[gb]),
          .axm_w_ready       (axm_w_ready[gb]),
          .ctl_part_mask     (ctl_part_mask),
          .ctl_mask_write    (ctl_mask_write),
          .ctl_scrub_interval(ctl_scrub_interval),
          .bank_init_done    (bank_init_done[gb]),
          .bank_err_valid    (err_port_valid[gb*ERR_PORTS+:ERR_PORTS]),
          .bank_err_type     (err_port_type[gb*ERR_PORTS*CL2_ERR_TYPE_W+:ERR_PORTS*CL2_ERR_TYPE_W]),
          .bank_err_line     (err_port_line[gb*ERR_PORTS*CL2_LA_W+:ERR_PORTS*CL2_LA_W]),
          .bank_err_syndrome (err_port_syndrome[gb*ERR_PORTS*CL2_SYNDROME_W+:ERR_PORTS*CL2_SYNDROME_W]),
          .bank_scrub_pass   (bank_scrub_pass[gb]),
          .bank_perf_event   (bank_perf_event[gb*CL2_PEV_N+:CL2_PEV_N]),
          .mnt_req_valid     (mnt_req_valid[gb]),
          .mnt_req_op        (mnt_req_op[gb*CL2_MOP_W+:CL2_MOP_W]),
          .mnt_req_line      (mnt_req_line[gb*CL2_LA_W+:CL2_LA_W]),
          .mnt_req_set       (mnt_req_set[gb*CL2_SET_W+:CL2_SET_W]),
          .mnt_req_way       (mnt_req_way[gb*CL2_WAY_W+:CL2_WAY_W]),
          .bank_mnt_take     (bank_mnt_take[gb]),
          .bank_mnt_done     (bank_mnt_done[gb]),
          .bank_mnt_status   (bank_mnt_status[gb*CL2_STATUS_W+:CL2_STATUS_W]),
          .bank_miss_valid   (bank_miss_valid[gb]),
          .bank_miss_core    (bank_miss_core[gb*CL2_CORE_W+:CL2_CORE_W]),
          .bank_miss_line    (bank_miss_line[gb*CL2_LA_W+:CL2_LA_W]),
          .bank_mshr_used    (bank_mshr_used[gb*USED_W+:USED_W])
      );
    end
  endgenerate

  // AXI MASTER PORTS
  // Port p serves PORT_BANKS consecutive banks starting at p * PORT_BANKS.
  generate
    for (gp = 0; gp < P; gp = gp + 1) begin : g_port
      if (gp < PORTS_USED) begin : g_used
        localparam integer BASE = gp * PORT_BANKS;

        cl2_axi_master #(
            .NBANK    (PORT_BANKS),
            .BANK_BASE(BASE)
        ) u_axi_master (
            .clk            (clk),
            .rst_n          (sys_rst_n),
            .bank_ar_valid  (bank_ar_valid[BASE+:PORT_BANKS]),
            .bank_ar_line   (bank_ar_line[BASE*CL2_LA_W+:PORT_BANKS*CL2_LA_W]),
            .bank_ar_half   (bank_ar_half[BASE+:PORT_BANKS]),
            .bank_ar_mshr   (bank_ar_mshr[BASE*CL2_MSHR_W+:PORT_BANKS*CL2_MSHR_W]),
            .axm_ar_ready   (axm_ar_ready[BASE+:PORT_BANKS]),
            .axm_r_valid    (axm_r_valid[BASE+:PORT_BANKS]),
            .axm_r_mshr     (axm_r_mshr[BASE*CL2_MSHR_W+:PORT_BANKS*CL2_MSHR_W]),
            .axm_r_half     (axm_r_half[BASE+:PORT_BANKS]),
            .axm_r_last     (axm_r_last[BASE+:PORT_BANKS]),
            .axm_r_err      (axm_r_err[BASE+:PORT_BANKS]),
            .axm_r_dec      (axm_r_dec[BASE+:PORT_BANKS]),
            .axm_r_data     (axm_r_data[BASE*BEAT_W+:PORT_BANKS*BEAT_W]),
            .bank_aw_valid  (bank_aw_valid[BASE+:PORT_BANKS]),
            .bank_aw_line   (bank_aw_line[BASE*CL2_LA_W+:PORT_BANKS*CL2_LA_W]),
            .axm_aw_ready   (axm_aw_ready[BASE+:PORT_BANKS]),
            .bank_w_valid   (bank_w_valid[BASE+:PORT_BANKS]),
            .bank_w_data    (bank_w_data[BASE*BEAT_W+:PORT_BANKS*BEAT_W]),
            .bank_w_last    (bank_w_last[BASE+:PORT_BANKS]),
            .axm_w_ready    (axm_w_ready[BASE+:PORT_BANKS]),
            .axm_err_valid  (axm_err_valid[gp]),
            .axm_err_line   (axm_err_line[gp*CL2_LA_W+:CL2_LA_W]),
            .axm_err_bank   (axm_err_bank[gp*CL2_BANK_ID_W+:CL2_BANK_ID_W]),
            .mnt_fence_open (mnt_fence_open[BASE+:PORT_BANKS]),
            .mnt_fence_close(mnt_fence_close[BASE+:PORT_BANKS]),
            .mnt_fence_line (mnt_fence_line),
            .mnt_fence_mask (mnt_fence_mask),
            .axm_fence_done (axm_fence_done[BASE+:PORT_BANKS]),
            .axm_fence_err  (axm_fence_err[BASE+:PORT_BANKS]),
            .m_axi_awvalid  (mem_axi_awvalid[gp]),
            .m_axi_awready  (mem_axi_awready[gp]),
            .m_axi_awid     (mem_axi_awid[gp*ID_W+:ID_W]),
            .m_axi_awaddr   (mem_axi_awaddr[gp*CL2_PA_W+:CL2_PA_W]),
            .m_axi_awlen    (mem_axi_awlen[gp*AXI_LEN_W+:AXI_LEN_W]),
            .m_axi_awsize   (mem_axi_awsize[gp*AXI_SIZE_W+:AXI_SIZE_W]),
            .m_axi_awburst  (mem_axi_awburst[gp*AXI_BURST_W+:AXI_BURST_W]),
            .m_axi_awcache  (mem_axi_awcache[gp*AXI_CACHE_W+:AXI_CACHE_W]),
            .m_axi_awprot   (mem_axi_awprot[gp*AXI_PROT_W+:AXI_PROT_W]),
            .m_axi_wvalid   (mem_axi_wvalid[gp]),
            .m_axi_wready   (mem_axi_wready[gp]),
            .m_axi_wdata    (mem_axi_wdata[gp*BEAT_W+:BEAT_W]),
            .m_axi_wstrb    (mem_axi_wstrb[gp*STRB_W+:STRB_W]),
            .m_axi_wlast    (mem_axi_wlast[gp]),
            .m_axi_bvalid   (mem_axi_bvalid[gp]),
            .m_axi_bready   (mem_axi_bready[gp]),
            .m_axi_bid      (mem_axi_bid[gp*ID_W+:ID_W]),
            .m_axi_bresp    (mem_axi_bresp[gp*AXI_RESP_W+:AXI_RESP_W]),
            .m_axi_arvalid  (mem_axi_arvalid[gp]),
            .m_axi_arready  (mem_axi_arready[gp]),
            .m_axi_arid     (mem_axi_arid[gp*ID_W+:ID_W]),
            .m_axi_araddr   (mem_axi_araddr[gp*CL2_PA_W+:CL2_PA_W]),
            .m_axi_arlen    (mem_axi_arlen[gp*AXI_LEN_W+:AXI_LEN_W]),
            .m_axi_arsize   (mem_axi_arsize[gp*AXI_SIZE_W+:AXI_SIZE_W]),
            .m_axi_arburst  (mem_axi_arburst[gp*AXI_BURST_W+:AXI_BURST_W]),
            .m_axi_arcache  (mem_axi_arcache[gp*AXI_CACHE_W+:AXI_CACHE_W]),
            .m_axi_arprot   (mem_axi_arprot[gp*AXI_PROT_W+:AXI_PROT_W]),
            .m_axi_rvalid   (mem_axi_rvalid[gp]),
            .m_axi_rready   (mem_axi_rready[gp]),
            .m_axi_rid      (mem_axi_rid[gp*ID_W+:ID_W]),
            .m_axi_rdata    (mem_axi_rdata[gp*BEAT_W+:BEAT_W]),
            .m_axi_rresp    (mem_axi_rresp[gp*AXI_RESP_W+:AXI_RESP_W]),
            .m_axi_rlast    (mem_axi_rlast[gp])
        );
      end else begin : g_idle
        // With one bank the second port carries no traffic. Its valids stay
        // low and its ready signals high.
        /* verilator lint_off UNUSEDSIGNAL */  // inputs of the idle port are ignored
        wire idle_inputs = &{1'b0, mem_axi_awready[gp], mem_axi_wready[gp], mem_axi_bvalid[gp],
            mem_axi_bid[gp*ID_W+:ID_W], mem_axi_bresp[gp*AXI_RESP_W+:AXI_RESP_W],
            mem_axi_arready[gp], mem_axi_rvalid[gp], mem_axi_rid[gp*ID_W+:ID_W],
            mem_axi_rdata[gp*BEAT_W+:BEAT_W], mem_axi_rresp[gp*AXI_RESP_W+:AXI_RESP_W],
            mem_axi_rlast[gp]};
        /* verilator lint_on UNUSEDSIGNAL */

        assign mem_axi_awvalid[gp] = 1'b0;
        assign mem_axi_awid[gp*ID_W+:ID_W] = {ID_W{1'b0}};
        assign mem_axi_awaddr[gp*CL2_PA_W+:CL2_PA_W] = {CL2_PA_W{1'b0}};
        assign mem_axi_awlen[gp*AXI_LEN_W+:AXI_LEN_W] = {AXI_LEN_W{1'b0}};
        assign mem_axi_awsize[gp*AXI_SIZE_W+:AXI_SIZE_W] = {AXI_SIZE_W{1'b0}};
        assign mem_axi_awburst[gp*AXI_BURST_W+:AXI_BURST_W] = {AXI_BURST_W{1'b0}};
        assign mem_axi_awcache[gp*AXI_CACHE_W+:AXI_CACHE_W] = {AXI_CACHE_W{1'b0}};
        assign mem_axi_awprot[gp*AXI_PROT_W+:AXI_PROT_W] = {AXI_PROT_W{1'b0}};
        assign mem_axi_wvalid[gp] = 1'b0;
        assign mem_axi_wdata[gp*BEAT_W+:BEAT_W] = {BEAT_W{1'b0}};
        assign mem_axi_wstrb[gp*STRB_W+:STRB_W] = {STRB_W{1'b0}};
        assign mem_axi_wlast[gp] = 1'b0;
        assign mem_axi_bready[gp] = 1'b1;
        assign mem_axi_arvalid[gp] = 1'b0;
        assign mem_axi_arid[gp*ID_W+:ID_W] = {ID_W{1'b0}};
        assign mem_axi_araddr[gp*CL2_PA_W+:CL2_PA_W] = {CL2_PA_W{1'b0}};
        assign mem_axi_arlen[gp*AXI_LEN_W+:AXI_LEN_W] = {AXI_LEN_W{1'b0}};
        assign mem_axi_arsize[gp*AXI_SIZE_W+:AXI_SIZE_W] = {AXI_SIZE_W{1'b0}};
        assign mem_axi_arburst[gp*AXI_BURST_W+:AXI_BURST_W] = {AXI_BURST_W{1'b0}};
        assign mem_axi_arcache[gp*AXI_CACHE_W+:AXI_CACHE_W] = {AXI_CACHE_W{1'b0}};
        assign mem_axi_arprot[gp*AXI_PROT_W+:AXI_PROT_W] = {AXI_PROT_W{1'b0}};
        assign mem_axi_rready[gp] = 1'b1;
        assign axm_err_valid[gp] = 1'b0;
        assign axm_err_line[gp*CL2_LA_W+:CL2_LA_W] = {CL2_LA_W{1'b0}};
        assign axm_err_bank[gp*CL2_BANK_ID_W+:CL2_BANK_ID_W] = {CL2_BANK_ID_W{1'b0}};
      end
    end
  endgenerate

  // COUNTED EVENTS
  // Registered here, so the counters see pulses from flops. A core sends at
  // most one request per cycle, each with a credit.
  always @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      top_req_event <= {N{1'b0}};
      top_ar_event  <= {P{1'b0}};
      top_aw_event  <= {P{1'b0}};
    end else begin
      top_req_event <= core_req_valid;
      top_ar_event  <= mem_axi_arvalid & mem_axi_arready;
      top_aw_event  <= mem_axi_awvalid & mem_axi_awready;
    end
  end

  // REGISTER BLOCK
  cl2_regs #(
      .BANKS       (BANKS),
      .SETS        (SETS),
      .HAS_PREFETCH(HAS_PREFETCH),
      .HAS_ATOMICS (HAS_ATOMICS),
      .HAS_IO      (HAS_IO),
      .HAS_ECC     (HAS_ECC),
      .HAS_COUNTERS(HAS_COUNTERS)
  ) u_regs (
      .clk               (clk),
      .rst_n             (sys_rst_n),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_paddr         (apb_paddr),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_pprot         (apb_pprot),
      .apb_prdata        (apb_prdata),
      .apb_pready        (apb_pready),
      .apb_pslverr       (apb_pslverr),
      .irq               (irq),
      .ctl_part_mask     (ctl_part_mask),
      .ctl_mask_write    (ctl_mask_write),
      .ctl_init_done     (ctl_init_done),
      .ctl_scrub_interval(ctl_scrub_interval),
      .ctl_pf_enable     (ctl_pf_enable),
      .ctl_pf_degree     (ctl_pf_degree),
      .ctl_pf_distance   (ctl_pf_distance),
      .ctl_pf_threshold  (ctl_pf_threshold),
      .bank_init_done    (bank_init_done),
      .bank_err_valid    (err_port_valid),
      .bank_err_type     (err_port_type),
      .bank_err_line     (err_port_line),
      .bank_err_syndrome (err_port_syndrome),
      .axm_err_valid     (axm_err_valid),
      .axm_err_line      (axm_err_line),
      .axm_err_bank      (axm_err_bank),
      .bank_scrub_pass   (bank_scrub_pass),
      .bank_perf_event   (bank_perf_event),
      .adp_req_event     (top_req_event),
      .axm_ar_event      (top_ar_event),
      .axm_aw_event      (top_aw_event),
      .mnt_req_valid     (mnt_req_valid),
      .mnt_req_op        (mnt_req_op),
      .mnt_req_line      (mnt_req_line),
      .mnt_req_set       (mnt_req_set),
      .mnt_req_way       (mnt_req_way),
      .bank_mnt_take     (bank_mnt_take),
      .bank_mnt_done     (bank_mnt_done),
      .bank_mnt_status   (bank_mnt_status),
      .mnt_fence_open    (mnt_fence_open),
      .mnt_fence_close   (mnt_fence_close),
      .mnt_fence_line    (mnt_fence_line),
      .mnt_fence_mask    (mnt_fence_mask),
      .axm_fence_done    (axm_fence_done),
      .axm_fence_err     (axm_fence_err)
  );

  // I/O PORT
  generate
    if (HAS_IO != 0) begin : g_io
      cl2_io_port #(
          .BANKS(BANKS),
          .SETS (SETS)
      ) u_io_port (
          .clk             (clk),
          .rst_n           (sys_rst_n),
          .ctl_init_done   (ctl_init_done),
          .io_axi_awvalid  (io_axi_awvalid),
          .io_axi_awready  (io_axi_awready),
          .io_axi_awid     (io_axi_awid),
          .io_axi_awaddr   (io_axi_awaddr),
          .io_axi_awlen    (io_axi_awlen),
          .io_axi_awsize   (io_axi_awsize),
          .io_axi_awburst  (io_axi_awburst),
          .io_axi_awlock   (io_axi_awlock),
          .io_axi_awcache  (io_axi_awcache),
          .io_axi_awprot   (io_axi_awprot),
          .io_axi_wvalid   (io_axi_wvalid),
          .io_axi_wready   (io_axi_wready),
          .io_axi_wdata    (io_axi_wdata),
          .io_axi_wstrb    (io_axi_wstrb),
          .io_axi_wlast    (io_axi_wlast),
          .io_axi_bvalid   (io_axi_bvalid),
          .io_axi_bready   (io_axi_bready),
          .io_axi_bid      (io_axi_bid),
          .io_axi_bresp    (io_axi_bresp),
          .io_axi_arvalid  (io_axi_arvalid),
          .io_axi_arready  (io_axi_arready),
          .io_axi_arid     (io_axi_arid),
          .io_axi_araddr   (io_axi_araddr),
          .io_axi_arlen    (io_axi_arlen),
          .io_axi_arsize   (io_axi_arsize),
          .io_axi_arburst  (io_axi_arburst),
          .io_axi_arlock   (io_axi_arlock),
          .io_axi_arcache  (io_axi_arcache),
          .io_axi_arprot   (io_axi_arprot),
          .io_axi_rvalid   (io_axi_rvalid),
          .io_axi_rready   (io_axi_rready),
          .io_axi_rid      (io_axi_rid),
          .io_axi_rdata    (io_axi_rdata),
          .io_axi_rresp    (io_axi_rresp),
          .io_axi_rlast    (io_axi_rlast),
          .iop_req_valid   (iop_req_valid),
          .iop_req_opcode  (iop_req_opcode),
          .iop_req_addr    (iop_req_addr),
          .iop_req_txn     (iop_req_txn),
          .iop_req_wdata   (iop_req_wdata),
          .iop_req_wstrb   (iop_req_wstrb),
          .xbar_req_grant  (xbar_req_grant[N*BANKS+:BANKS]),
          .xbar_rspd_valid (xbar_rspd_valid[N*BANKS+:BANKS]),
          .bank_rspd_opcode(bank_rspd_opcode),
          .bank_rspd_status(bank_rspd_status),
          .bank_rspd_txn   (bank_rspd_txn),
          .bank_rspd_half  (bank_rspd_half),
          .bank_rspd_last  (bank_rspd_last),
          .bank_rspd_data  (bank_rspd_data),
          .xbar_rspc_valid (xbar_rspc_valid[N*BANKS+:BANKS]),
          .bank_rspc_opcode(bank_rspc_opcode),
          .bank_rspc_status(bank_rspc_status),
          .bank_rspc_txn   (bank_rspc_txn),
          .iop_rsp_free    (iop_rsp_free)
      );
    end else begin : g_no_io
      // The slave port answers every burst with DECERR and source 8 stays
      // idle.
      /* verilator lint_off UNUSEDSIGNAL */  // grants and responses of source 8 never come
      wire idle_inputs = &{1'b0, xbar_req_grant[N*BANKS+:BANKS], xbar_rspd_valid[N*BANKS+:BANKS],
          xbar_rspc_valid[N*BANKS+:BANKS]};
      /* verilator lint_on UNUSEDSIGNAL */

      assign iop_req_valid  = {BANKS{1'b0}};
      assign iop_req_opcode = {(BANKS * CL2_BOP_W) {1'b0}};
      assign iop_req_addr   = {(BANKS * CL2_PA_W) {1'b0}};
      assign iop_req_txn    = {(BANKS * CL2_TXN_W) {1'b0}};
      assign iop_req_wdata  = {(BANKS * CL2_LINE_W) {1'b0}};
      assign iop_req_wstrb  = {(BANKS * CL2_STRB_W) {1'b0}};
      assign iop_rsp_free   = {BANKS{1'b0}};

      cl2_io_decerr u_io_decerr (
          .clk           (clk),
          .rst_n         (sys_rst_n),
          .ctl_init_done (ctl_init_done),
          .io_axi_awvalid(io_axi_awvalid),
          .io_axi_awready(io_axi_awready),
          .io_axi_awid   (io_axi_awid),
          .io_axi_awaddr (io_axi_awaddr),
          .io_axi_awlen  (io_axi_awlen),
          .io_axi_awsize (io_axi_awsize),
          .io_axi_awburst(io_axi_awburst),
          .io_axi_awlock (io_axi_awlock),
          .io_axi_awcache(io_axi_awcache),
          .io_axi_awprot (io_axi_awprot),
          .io_axi_wvalid (io_axi_wvalid),
          .io_axi_wready (io_axi_wready),
          .io_axi_wdata  (io_axi_wdata),
          .io_axi_wstrb  (io_axi_wstrb),
          .io_axi_wlast  (io_axi_wlast),
          .io_axi_bvalid (io_axi_bvalid),
          .io_axi_bready (io_axi_bready),
          .io_axi_bid    (io_axi_bid),
          .io_axi_bresp  (io_axi_bresp),
          .io_axi_arvalid(io_axi_arvalid),
          .io_axi_arready(io_axi_arready),
          .io_axi_arid   (io_axi_arid),
          .io_axi_araddr (io_axi_araddr),
          .io_axi_arlen  (io_axi_arlen),
          .io_axi_arsize (io_axi_arsize),
          .io_axi_arburst(io_axi_arburst),
          .io_axi_arlock (io_axi_arlock),
          .io_axi_arcache(io_axi_arcache),
          .io_axi_arprot (io_axi_arprot),
          .io_axi_rvalid (io_axi_rvalid),
          .io_axi_rready (io_axi_rready),
          .io_axi_rid    (io_axi_rid),
          .io_axi_rdata  (io_axi_rdata),
          .io_axi_rresp  (io_axi_rresp),
          .io_axi_rlast  (io_axi_rlast)
      );
    end
  endgenerate

  // PREFETCHER
  generate
    if (HAS_PREFETCH != 0) begin : g_prefetch
      cl2_prefetch #(
          .BANKS(BANKS),
          .SETS (SETS)
      ) u_prefetch (
          .clk             (clk),
          .rst_n           (sys_rst_n),
          .ctl_init_done   (ctl_init_done),
          .ctl_pf_enable   (ctl_pf_enable),
          .ctl_pf_degree   (ctl_pf_degree),
          .ctl_pf_distance (ctl_pf_distance),
          .ctl_pf_threshold(ctl_pf_threshold),
          .bank_miss_valid (bank_miss_valid),
          .bank_miss_core  (bank_miss_core),
          .bank_miss_line  (bank_miss_line),
          .bank_mshr_used  (bank_mshr_used),
          .pf_req_valid    (pf_req_valid),
          .pf_req_opcode   (pf_req_opcode),
          .pf_req_addr     (pf_req_addr),
          .pf_req_core     (pf_req_core),
          .xbar_pf_grant   (xbar_pf_grant)
      );
    end else begin : g_no_prefetch
      /* verilator lint_off UNUSEDSIGNAL */  // the prefetcher's inputs have no sink
      wire idle_inputs = &{1'b0, ctl_pf_enable, ctl_pf_degree, ctl_pf_distance, ctl_pf_threshold,
          bank_miss_valid, bank_miss_core, bank_miss_line, bank_mshr_used, xbar_pf_grant};
      /* verilator lint_on UNUSEDSIGNAL */

      assign pf_req_valid  = {BANKS{1'b0}};
      assign pf_req_opcode = {(BANKS * CL2_BOP_W) {1'b0}};
      assign pf_req_addr   = {(BANKS * CL2_PA_W) {1'b0}};
      assign pf_req_core   = {(BANKS * CL2_CORE_W) {1'b0}};
    end
  endgenerate

endmodule
