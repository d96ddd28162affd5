`timescale 1ns / 1ps

module tb_top #(
    parameter integer BANKS        = 4,
    parameter integer SETS         = 512,
    parameter integer HAS_PREFETCH = 1,
    parameter integer HAS_ATOMICS  = 1,
    parameter integer HAS_IO       = 1,
    parameter integer HAS_ECC      = 1,
    parameter integer HAS_COUNTERS = 1
);

  import cl2_ref_pkg::*;
  import cl2_env_pkg::*;
  import cl2_top_tests_pkg::*;
  import cl2_feat_tests_pkg::*;
  import cl2_io_agent_pkg::*;

  localparam integer N = 8;

  // CLOCK
  logic clk = 0;
  always #5 clk = ~clk;

  // INTERFACES
  cl2_sys_if sys (clk);

  // The level starts high so that the environment's reset at 1 ns is a
  // falling edge, which resets the synchronizer before the first clock edge.
  // Otherwise a random initial low level gives no edge, and the first edge
  // sees flops that have not been reset.
  initial sys.rst_n = 1'b1;
  cl2_core_if core[N] (clk);
  cl2_axi_if mem[2] (clk);
  cl2_axi_if io (clk);
  cl2_apb_if apb (clk);

  // FLATTENED CORE PORTS
  wire [     N-1:0] core_link_core_ready;
  wire [     N-1:0] core_link_l2_ready;
  wire [     N-1:0] core_req_valid;
  wire [   N*2-1:0] core_req_opcode;
  wire [  N*44-1:0] core_req_addr;
  wire [   N*6-1:0] core_req_txn;
  wire [   N*4-1:0] core_req_amo_op;
  wire [     N-1:0] core_req_amo_size;
  wire [  N*64-1:0] core_req_amo_data;
  wire [     N-1:0] core_req_credit;
  wire [     N-1:0] core_snp_valid;
  wire [     N-1:0] core_snp_opcode;
  wire [  N*38-1:0] core_snp_addr;
  wire [   N*8-1:0] core_snp_stag;
  wire [     N-1:0] core_snp_credit;
  wire [     N-1:0] core_srsp_valid;
  wire [   N*3-1:0] core_srsp_opcode;
  wire [  N*38-1:0] core_srsp_addr;
  wire [   N*8-1:0] core_srsp_stag;
  wire [   N*6-1:0] core_srsp_txn;
  wire [     N-1:0] core_srsp_last;
  wire [ N*256-1:0] core_srsp_data;
  wire [     N-1:0] core_srsp_credit;
  wire [     N-1:0] core_rsp_valid;
  wire [   N*3-1:0] core_rsp_opcode;
  wire [   N*2-1:0] core_rsp_status;
  wire [   N*6-1:0] core_rsp_txn;
  wire [   N*7-1:0] core_rsp_ctag;
  wire [     N-1:0] core_rsp_half;
  wire [     N-1:0] core_rsp_last;
  wire [ N*256-1:0] core_rsp_data;
  wire [     N-1:0] core_rsp_credit;
  wire [     N-1:0] core_ack_valid;
  wire [   N*7-1:0] core_ack_ctag;
  wire [     N-1:0] core_ack_credit;

  for (genvar c = 0; c < N; c++) begin : g_core
    assign core_link_core_ready[c]        = core[c].link_core_ready;
    assign core[c].link_l2_ready          = core_link_l2_ready[c];
    assign core_req_valid[c]              = core[c].req_valid;
    assign core_req_opcode[c*2+:2]        = core[c].req_opcode;
    assign core_req_addr[c*44+:44]        = core[c].req_addr;
    assign core_req_txn[c*6+:6]           = core[c].req_txn;
    assign core_req_amo_op[c*4+:4]        = core[c].req_amo_op;
    assign core_req_amo_size[c]           = core[c].req_amo_size;
    assign core_req_amo_data[c*64+:64]    = core[c].req_amo_data;
    assign core[c].req_credit             = core_req_credit[c];
    assign core[c].snp_valid              = core_snp_valid[c];
    assign core[c].snp_opcode             = core_snp_opcode[c];
    assign core[c].snp_addr               = core_snp_addr[c*38+:38];
    assign core[c].snp_stag               = core_snp_stag[c*8+:8];
    assign core_snp_credit[c]             = core[c].snp_credit;
    assign core_srsp_valid[c]             = core[c].srsp_valid;
    assign core_srsp_opcode[c*3+:3]       = core[c].srsp_opcode;
    assign core_srsp_addr[c*38+:38]       = core[c].srsp_addr;
    assign core_srsp_stag[c*8+:8]         = core[c].srsp_stag;
    assign core_srsp_txn[c*6+:6]          = core[c].srsp_txn;
    assign core_srsp_last[c]              = core[c].srsp_last;
    assign core_srsp_data[c*256+:256]     = core[c].srsp_data;
    assign core[c].srsp_credit            = core_srsp_credit[c];
    assign core[c].rsp_valid              = core_rsp_valid[c];
    assign core[c].rsp_opcode             = core_rsp_opcode[c*3+:3];
    assign core[c].rsp_status             = core_rsp_status[c*2+:2];
    assign core[c].rsp_txn                = core_rsp_txn[c*6+:6];
    assign core[c].rsp_ctag               = core_rsp_ctag[c*7+:7];
    assign core[c].rsp_half               = core_rsp_half[c];
    assign core[c].rsp_last               = core_rsp_last[c];
    assign core[c].rsp_data               = core_rsp_data[c*256+:256];
    assign core_rsp_credit[c]             = core[c].rsp_credit;
    assign core_ack_valid[c]              = core[c].ack_valid;
    assign core_ack_ctag[c*7+:7]          = core[c].ack_ctag;
    assign core[c].ack_credit             = core_ack_credit[c];
  end

  // FLATTENED MEMORY PORTS
  wire [  1:0] mem_axi_awvalid;
  wire [  1:0] mem_axi_awready;
  wire [ 11:0] mem_axi_awid;
  wire [ 87:0] mem_axi_awaddr;
  wire [ 15:0] mem_axi_awlen;
  wire [  5:0] mem_axi_awsize;
  wire [  3:0] mem_axi_awburst;
  wire [  7:0] mem_axi_awcache;
  wire [  5:0] mem_axi_awprot;
  wire [  1:0] mem_axi_wvalid;
  wire [  1:0] mem_axi_wready;
  wire [511:0] mem_axi_wdata;
  wire [ 63:0] mem_axi_wstrb;
  wire [  1:0] mem_axi_wlast;
  wire [  1:0] mem_axi_bvalid;
  wire [  1:0] mem_axi_bready;
  wire [ 11:0] mem_axi_bid;
  wire [  3:0] mem_axi_bresp;
  wire [  1:0] mem_axi_arvalid;
  wire [  1:0] mem_axi_arready;
  wire [ 11:0] mem_axi_arid;
  wire [ 87:0] mem_axi_araddr;
  wire [ 15:0] mem_axi_arlen;
  wire [  5:0] mem_axi_arsize;
  wire [  3:0] mem_axi_arburst;
  wire [  7:0] mem_axi_arcache;
  wire [  5:0] mem_axi_arprot;
  wire [  1:0] mem_axi_rvalid;
  wire [  1:0] mem_axi_rready;
  wire [ 11:0] mem_axi_rid;
  wire [511:0] mem_axi_rdata;
  wire [  3:0] mem_axi_rresp;
  wire [  1:0] mem_axi_rlast;

  for (genvar p = 0; p < 2; p++) begin : g_mem
    assign mem[p].awvalid          = mem_axi_awvalid[p];
    assign mem_axi_awready[p]      = mem[p].awready;
    assign mem[p].awid             = mem_axi_awid[p*6+:6];
    assign mem[p].awaddr           = mem_axi_awaddr[p*44+:44];
    assign mem[p].awlen            = mem_axi_awlen[p*8+:8];
    assign mem[p].awsize           = mem_axi_awsize[p*3+:3];
    assign mem[p].awburst          = mem_axi_awburst[p*2+:2];
    assign mem[p].awlock           = 1'b0;
    assign mem[p].awcache          = mem_axi_awcache[p*4+:4];
    assign mem[p].awprot           = mem_axi_awprot[p*3+:3];
    assign mem[p].wvalid           = mem_axi_wvalid[p];
    assign mem_axi_wready[p]       = mem[p].wready;
    assign mem[p].wdata            = mem_axi_wdata[p*256+:256];
    assign mem[p].wstrb            = mem_axi_wstrb[p*32+:32];
    assign mem[p].wlast            = mem_axi_wlast[p];
    assign mem_axi_bvalid[p]       = mem[p].bvalid;
    assign mem[p].bready           = mem_axi_bready[p];
    assign mem_axi_bid[p*6+:6]     = mem[p].bid;
    assign mem_axi_bresp[p*2+:2]   = mem[p].bresp;
    assign mem[p].arvalid          = mem_axi_arvalid[p];
    assign mem_axi_arready[p]      = mem[p].arready;
    assign mem[p].arid             = mem_axi_arid[p*6+:6];
    assign mem[p].araddr           = mem_axi_araddr[p*44+:44];
    assign mem[p].arlen            = mem_axi_arlen[p*8+:8];
    assign mem[p].arsize           = mem_axi_arsize[p*3+:3];
    assign mem[p].arburst          = mem_axi_arburst[p*2+:2];
    assign mem[p].arlock           = 1'b0;
    assign mem[p].arcache          = mem_axi_arcache[p*4+:4];
    assign mem[p].arprot           = mem_axi_arprot[p*3+:3];
    assign mem_axi_rvalid[p]       = mem[p].rvalid;
    assign mem[p].rready           = mem_axi_rready[p];
    assign mem_axi_rid[p*6+:6]     = mem[p].rid;
    assign mem_axi_rdata[p*256+:256] = mem[p].rdata;
    assign mem_axi_rresp[p*2+:2]   = mem[p].rresp;
    assign mem_axi_rlast[p]        = mem[p].rlast;
  end

  // DESIGN
  cl2_top #(
      .BANKS       (BANKS),
      .SETS        (SETS),
      .HAS_PREFETCH(HAS_PREFETCH),
      .HAS_ATOMICS (HAS_ATOMICS),
      .HAS_IO      (HAS_IO),
      .HAS_ECC     (HAS_ECC),
      .HAS_COUNTERS(HAS_COUNTERS)
  ) dut (
      .clk                 (clk),
      .rst_n               (sys.rst_n),
      .irq                 (sys.irq),
      .core_link_core_ready(core_link_core_ready),
      .core_link_l2_ready  (core_link_l2_ready),
      .core_req_valid      (core_req_valid),
      .core_req_opcode     (core_req_opcode),
      .core_req_addr       (core_req_addr),
      .core_req_txn        (core_req_txn),
      .core_req_amo_op     (core_req_amo_op),
      .core_req_amo_size   (core_req_amo_size),
      .core_req_amo_data   (core_req_amo_data),
      .core_req_credit     (core_req_credit),
      .core_snp_valid      (core_snp_valid),
      .core_snp_opcode     (core_snp_opcode),
      .core_snp_addr       (core_snp_addr),
      .core_snp_stag       (core_snp_stag),
      .core_snp_credit     (core_snp_credit),
      .core_srsp_valid     (core_srsp_valid),
      .core_srsp_opcode    (core_srsp_opcode),
      .core_srsp_addr      (core_srsp_addr),
      .core_srsp_stag      (core_srsp_stag),
      .core_srsp_txn       (core_srsp_txn),
      .core_srsp_last      (core_srsp_last),
      .core_srsp_data      (core_srsp_data),
      .core_srsp_credit    (core_srsp_credit),
      .core_rsp_valid      (core_rsp_valid),
      .core_rsp_opcode     (core_rsp_opcode),
      .core_rsp_status     (core_rsp_status),
      .core_rsp_txn        (core_rsp_txn),
      .core_rsp_ctag       (core_rsp_ctag),
      .core_rsp_half       (core_rsp_half),
      .core_rsp_last       (core_rsp_last),
      .core_rsp_data       (core_rsp_data),
      .core_rsp_credit     (core_rsp_credit),
      .core_ack_valid      (core_ack_valid),
      .core_ack_ctag       (core_ack_ctag),
      .core_ack_credit     (core_ack_credit),
      .mem_axi_awvalid     (mem_axi_awvalid),
      .mem_axi_awready     (mem_axi_awready),
      .mem_axi_awid        (mem_axi_awid),
      .mem_axi_awaddr      (mem_axi_awaddr),
      .mem_axi_awlen       (mem_axi_awlen),
      .mem_axi_awsize      (mem_axi_awsize),
      .mem_axi_awburst     (mem_axi_awburst),
      .mem_axi_awcache     (mem_axi_awcache),
      .mem_axi_awprot      (mem_axi_awprot),
      .mem_axi_wvalid      (mem_axi_wvalid),
      .mem_axi_wready      (mem_axi_wready),
      .mem_axi_wdata       (mem_axi_wdata),
      .mem_axi_wstrb       (mem_axi_wstrb),
      .mem_axi_wlast       (mem_axi_wlast),
      .mem_axi_bvalid      (mem_axi_bvalid),
      .mem_axi_bready      (mem_axi_bready),
      .mem_axi_bid         (mem_axi_bid),
      .mem_axi_bresp       (mem_axi_bresp),
      .mem_axi_arvalid     (mem_axi_arvalid),
      .mem_axi_arready     (mem_axi_arready),
      .mem_axi_arid        (mem_axi_arid),
      .mem_axi_araddr      (mem_axi_araddr),
      .mem_axi_arlen       (mem_axi_arlen),
      .mem_axi_arsize      (mem_axi_arsize),
      .mem_axi_arburst     (mem_axi_arburst),
      .mem_axi_arcache     (mem_axi_arcache),
      .mem_axi_arprot      (mem_axi_arprot),
      .mem_axi_rvalid      (mem_axi_rvalid),
      .mem_axi_rready      (mem_axi_rready),
      .mem_axi_rid         (mem_axi_rid),
      .mem_axi_rdata       (mem_axi_rdata),
      .mem_axi_rresp       (mem_axi_rresp),
      .mem_axi_rlast       (mem_axi_rlast),
      .io_axi_awvalid      (io.awvalid),
      .io_axi_awready      (io.awready),
      .io_axi_awid         (io.awid),
      .io_axi_awaddr       (io.awaddr),
      .io_axi_awlen        (io.awlen),
      .io_axi_awsize       (io.awsize),
      .io_axi_awburst      (io.awburst),
      .io_axi_awlock       (io.awlock),
      .io_axi_awcache      (io.awcache),
      .io_axi_awprot       (io.awprot),
      .io_axi_wvalid       (io.wvalid),
      .io_axi_wready       (io.wready),
      .io_axi_wdata        (io.wdata),
      .io_axi_wstrb        (io.wstrb),
      .io_axi_wlast        (io.wlast),
      .io_axi_bvalid       (io.bvalid),
      .io_axi_bready       (io.bready),
      .io_axi_bid          (io.bid),
      .io_axi_bresp        (io.bresp),
      .io_axi_arvalid      (io.arvalid),
      .io_axi_arready      (io.arready),
      .io_axi_arid         (io.arid),
      .io_axi_araddr       (io.araddr),
      .io_axi_arlen        (io.arlen),
      .io_axi_arsize       (io.arsize),
      .io_axi_arburst      (io.arburst),
      .io_axi_arlock       (io.arlock),
      .io_axi_arcache      (io.arcache),
      .io_axi_arprot       (io.arprot),
      .io_axi_rvalid       (io.rvalid),
      .io_axi_rready       (io.rready),
      .io_axi_rid          (io.rid),
      .io_axi_rdata        (io.rdata),
      .io_axi_rresp        (io.rresp),
      .io_axi_rlast        (io.rlast),
      .apb_psel            (apb.psel),
      .apb_penable         (apb.penable),
      .apb_pwrite          (apb.pwrite),
      .apb_paddr           (apb.paddr),
      .apb_pwdata          (apb.pwdata),
      .apb_pstrb           (apb.pstrb),
      .apb_pprot           (apb.pprot),
      .apb_prdata          (apb.prdata),
      .apb_pready          (apb.pready),
      .apb_pslverr         (apb.pslverr)
  );

  `include "cl2_ecc_inject.svh"
  `include "dv/top/cl2_victim_door.svh"

  // TEST
  virtual cl2_core_if core_vif[N];
  virtual cl2_axi_if mem_vif[2];

  for (genvar c = 0; c < N; c++) begin : g_core_vif
    initial core_vif[c] = core[c];
  end
  for (genvar p = 0; p < 2; p++) begin : g_mem_vif
    initial mem_vif[p] = mem[p];
  end

  initial begin
    cl2_build build = new();
    cl2_env env;
    cl2_top_tests tests;
    cl2_feat_tests feat_tests;
    cl2_ecc_backdoor ecc_door;
    cl2_victim_backdoor victim_door;
    cl2_io_hit_load io_load;
    string name;
    int seed;

    if (!$value$plusargs("test=%s", name)) name = "random";
    if ($value$plusargs("verilator+seed+%d", seed)) void'($urandom(seed));
    build.banks = BANKS;
    build.sets = SETS;
    build.has_prefetch = HAS_PREFETCH != 0;
    build.has_atomics = HAS_ATOMICS != 0;
    build.has_io = HAS_IO != 0;
    build.has_ecc = HAS_ECC != 0;
    build.has_counters = HAS_COUNTERS != 0;
    #1;
    env = new(name, build, sys, core_vif, mem_vif, io, apb);
    tests = new(env);
    ecc_door = new();
    feat_tests = new(env, ecc_door);
    victim_door = new();
    feat_tests.victim_ram = victim_door;

    // The I/O master of every test checks the port the build has
    feat_tests.io.coherent = build.has_io;
    feat_tests.io.expect_decerr = !build.has_io;
    env.io = feat_tests.io;
    io_load = new(feat_tests.io);
    tests.io_load = io_load;
    $display("test %s BANKS=%0d SETS=%0d HAS=%0d%0d%0d%0d%0d", name, BANKS, SETS, HAS_PREFETCH, HAS_ATOMICS, HAS_IO,
             HAS_ECC, HAS_COUNTERS);
    fork
      env.run();
    join_none
    if (feat_tests.owns(name)) feat_tests.run(name);
    else tests.run(name);
  end

  final if (passed_message != "") $display("%s", passed_message);

endmodule
