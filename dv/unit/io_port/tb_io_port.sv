// Unit testbench of the I/O port against bank stubs.
module tb_io_port;

  import io_port_tb_pkg::*;

  parameter int BANKS = 4;
  parameter int SETS = 16;

  logic clk = 1'b0;
  always #5ns clk = ~clk;

  io_sys_if sys (clk);
  cl2_axi_if axi (clk);
  io_bank_if bank_if[BANKS] (clk);

  // DUT
  logic [BANKS-1:0] req_valid;
  logic [BANKS*3-1:0] req_opcode;
  logic [BANKS*44-1:0] req_addr;
  logic [BANKS*6-1:0] req_txn;
  logic [BANKS*512-1:0] req_wdata;
  logic [BANKS*64-1:0] req_wstrb;
  logic [BANKS-1:0] grant;
  logic [BANKS-1:0] rspd_valid;
  logic [BANKS*3-1:0] rspd_opcode;
  logic [BANKS*2-1:0] rspd_status;
  logic [BANKS*6-1:0] rspd_txn;
  logic [BANKS-1:0] rspd_half;
  logic [BANKS-1:0] rspd_last;
  logic [BANKS*256-1:0] rspd_data;
  logic [BANKS-1:0] rspc_valid;
  logic [BANKS*3-1:0] rspc_opcode;
  logic [BANKS*2-1:0] rspc_status;
  logic [BANKS*6-1:0] rspc_txn;
  logic [BANKS-1:0] rsp_free;

  cl2_io_port #(
      .BANKS(BANKS),
      .SETS (SETS)
  ) u_dut (
      .clk             (clk),
      .rst_n           (sys.rst_n),
      .ctl_init_done   (sys.init_done),
      .io_axi_awvalid  (axi.awvalid),
      .io_axi_awready  (axi.awready),
      .io_axi_awid     (axi.awid),
      .io_axi_awaddr   (axi.awaddr),
      .io_axi_awlen    (axi.awlen),
      .io_axi_awsize   (axi.awsize),
      .io_axi_awburst  (axi.awburst),
      .io_axi_awlock   (axi.awlock),
      .io_axi_awcache  (axi.awcache),
      .io_axi_awprot   (axi.awprot),
      .io_axi_wvalid   (axi.wvalid),
      .io_axi_wready   (axi.wready),
      .io_axi_wdata    (axi.wdata),
      .io_axi_wstrb    (axi.wstrb),
      .io_axi_wlast    (axi.wlast),
      .io_axi_bvalid   (axi.bvalid),
      .io_axi_bready   (axi.bready),
      .io_axi_bid      (axi.bid),
      .io_axi_bresp    (axi.bresp),
      .io_axi_arvalid  (axi.arvalid),
      .io_axi_arready  (axi.arready),
      .io_axi_arid     (axi.arid),
      .io_axi_araddr   (axi.araddr),
      .io_axi_arlen    (axi.arlen),
      .io_axi_arsize   (axi.arsize),
      .io_axi_arburst  (axi.arburst),
      .io_axi_arlock   (axi.arlock),
      .io_axi_arcache  (axi.arcache),
      .io_axi_arprot   (axi.arprot),
      .io_axi_rvalid   (axi.rvalid),
      .io_axi_rready   (axi.rready),
      .io_axi_rid      (axi.rid),
      .io_axi_rdata    (axi.rdata),
      .io_axi_rresp    (axi.rresp),
      .io_axi_rlast    (axi.rlast),
      .iop_req_valid   (req_valid),
      .iop_req_opcode  (req_opcode),
      .iop_req_addr    (req_addr),
      .iop_req_txn     (req_txn),
      .iop_req_wdata   (req_wdata),
      .iop_req_wstrb   (req_wstrb),
      .xbar_req_grant  (grant),
      .xbar_rspd_valid (rspd_valid),
      .bank_rspd_opcode(rspd_opcode),
      .bank_rspd_status(rspd_status),
      .bank_rspd_txn   (rspd_txn),
      .bank_rspd_half  (rspd_half),
      .bank_rspd_last  (rspd_last),
      .bank_rspd_data  (rspd_data),
      .xbar_rspc_valid (rspc_valid),
      .bank_rspc_opcode(rspc_opcode),
      .bank_rspc_status(rspc_status),
      .bank_rspc_txn   (rspc_txn),
      .iop_rsp_free    (rsp_free)
  );

  // BANK STUB WIRING
  // The stubs are reset with the port, so their valids drop with rst_n.
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign bank_if[b].req_valid = req_valid[b];
    assign bank_if[b].req_opcode = req_opcode[b*3+:3];
    assign bank_if[b].req_addr = req_addr[b*44+:44];
    assign bank_if[b].req_txn = req_txn[b*6+:6];
    assign bank_if[b].req_wdata = req_wdata[b*512+:512];
    assign bank_if[b].req_wstrb = req_wstrb[b*64+:64];
    assign bank_if[b].rsp_free = rsp_free[b];
    assign grant[b] = bank_if[b].grant && sys.rst_n;
    assign rspd_valid[b] = bank_if[b].rspd_valid && sys.rst_n;
    assign rspd_opcode[b*3+:3] = bank_if[b].rspd_opcode;
    assign rspd_status[b*2+:2] = bank_if[b].rspd_status;
    assign rspd_txn[b*6+:6] = bank_if[b].rspd_txn;
    assign rspd_half[b] = bank_if[b].rspd_half;
    assign rspd_last[b] = bank_if[b].rspd_last;
    assign rspd_data[b*256+:256] = bank_if[b].rspd_data;
    assign rspc_valid[b] = bank_if[b].rspc_valid && sys.rst_n;
    assign rspc_opcode[b*3+:3] = bank_if[b].rspc_opcode;
    assign rspc_status[b*2+:2] = bank_if[b].rspc_status;
    assign rspc_txn[b*6+:6] = bank_if[b].rspc_txn;
  end

  // TEST
  virtual io_bank_if bank_vif[BANKS];

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_vif
    initial bank_vif[b] = bank_if[b];
  end

  initial begin
    io_memory mem;
    io_scoreboard sb;
    io_master master;
    io_env env;
    io_bank_stub stub;
    int value;

    #1ns;
    mem = new();
    sb = new(mem);
    master = new(axi, sb);
    env = new(sys, axi, mem, sb, master);
    for (int b = 0; b < BANKS; b++) begin
      stub = new(bank_vif[b], b, sb, mem);
      env.stubs.push_back(stub);
    end

    // KNOBS
    if ($value$plusargs("reads=%d", value)) master.reads_total = value;
    if ($value$plusargs("writes=%d", value)) master.writes_total = value;
    if ($value$plusargs("ids=%d", value)) master.ids = value;
    if ($value$plusargs("issue=%d", value)) master.issue_pct = value;
    if ($value$plusargs("valid=%d", value)) master.valid_pct = value;
    if ($value$plusargs("rready=%d", value)) master.rready_pct = value;
    if ($value$plusargs("bready=%d", value)) master.bready_pct = value;
    if ($value$plusargs("w_lead=%d", value)) master.w_lead = value;
    if ($value$plusargs("max_len=%d", value)) master.max_len = value;
    if ($value$plusargs("same_id=%d", value)) master.same_id_pct = value;
    if ($value$plusargs("full=%d", value)) master.full_pct = value;
    if ($value$plusargs("zero=%d", value)) master.zero_pct = value;
    if ($value$plusargs("narrow=%d", value)) master.narrow_pct = value;
    if ($value$plusargs("stray=%d", value)) master.stray_pct = value;
    if ($value$plusargs("stream_bank=%d", value)) master.stream_bank = value;
    if ($test$plusargs("stream_random")) master.stream_random = 1;
    master.bank_bits = $clog2(BANKS);
    master.set_bits  = $clog2(SETS);
    if ($value$plusargs("wait_cap=%d", value)) env.wait_cap = value;
    if ($value$plusargs("max_latency=%d", value)) env.max_latency = value;
    if ($value$plusargs("cycles=%d", value)) env.max_cycles = value;
    if ($value$plusargs("stall=%d", value)) env.stall_limit = value;
    if ($value$plusargs("resets=%d", value)) env.resets = value;
    if ($value$plusargs("reset_gap=%d", value)) env.reset_gap = value;
    if ($value$plusargs("init_min=%d", value)) env.init_min = value;
    if ($value$plusargs("init_max=%d", value)) env.init_max = value;
    if (env.init_min > env.init_max) env.init_min = env.init_max;
    foreach (env.stubs[b]) begin
      if ($value$plusargs("grant=%d", value)) env.stubs[b].grant_pct = value;
      if ($value$plusargs("lat_min=%d", value)) env.stubs[b].latency_min = value;
      if ($value$plusargs("lat_max=%d", value)) env.stubs[b].latency_max = value;
      if ($value$plusargs("pause=%d", value)) env.stubs[b].pause_pct = value;
      if ($value$plusargs("errors=%d", value)) env.stubs[b].error_permille = value;
      if (env.stubs[b].latency_min > env.stubs[b].latency_max)
        env.stubs[b].latency_min = env.stubs[b].latency_max;
    end

    // Streaming: full-size INCR bursts back to back, banks that grant every
    // head at once and answer after a fixed latency
    if ($test$plusargs("stream")) begin
      env.stream = 1;
      master.stream = 1;
      master.issue_pct = 100;
      master.valid_pct = 100;
      master.rready_pct = 100;
      master.bready_pct = 100;
      if ($value$plusargs("stream_beats=%d", value)) master.stream_beats = value;
      if ($value$plusargs("min_rate_pct=%d", value)) env.min_rate = real'(value) / 100.0;
      foreach (env.stubs[b]) begin
        env.stubs[b].grant_pct = 100;
        env.stubs[b].pause_pct = 0;
        env.stubs[b].max_pending = 128;
        env.stubs[b].error_permille = 0;
      end
      // A loaded bank grants the port once in every n cycles
      if ($value$plusargs("grant_every=%d", value)) env.stubs[0].grant_every = value;
    end

    $display("BANKS=%0d SETS=%0d reads %0d writes %0d ids %0d", BANKS, SETS, master.reads_total,
             master.writes_total, master.ids);
    env.run();
  end

  final if (test_passed) $display("TEST PASSED");

endmodule
