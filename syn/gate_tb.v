// Reset and one directed coherence test on the cl2_top netlist in Icarus.
`timescale 1ns / 1ps

module gate_tb #(
    parameter integer BANKS  = 1,
    parameter integer SETS   = 4,
    parameter integer HAS_IO = 1
);

  localparam integer N = 8;
  localparam integer P = 2;
  localparam integer LA_W = 38;
  localparam integer BEAT_W = 256;
  localparam integer CYCLE_LIMIT = 20000;
  localparam [31:0] ID_VALUE = 32'h434C3200;
  localparam [31:0] BUILD_VALUE = 32'h00001B00 | ((HAS_IO != 0) ? 32'h400 : 32'h0) | ($clog2(SETS) << 4) | BANKS;

  // Two lines in bank 0, both sent with their upper half critical
  localparam [43:0] LINE_A = 44'h0_1234_5678_60;
  localparam [43:0] LINE_B = 44'h0_1234_5679_a0;

  // CLOCK AND RESET
  reg clk = 1'b0;
  reg rst_n = 1'bx;
  always #5 clk = ~clk;

  // DESIGN INPUTS
  reg  [       N-1:0] core_link_core_ready;
  reg  [       N-1:0] core_req_valid;
  reg  [     N*2-1:0] core_req_opcode;
  reg  [    N*44-1:0] core_req_addr;
  reg  [     N*6-1:0] core_req_txn;
  reg  [     N*4-1:0] core_req_amo_op;
  reg  [       N-1:0] core_req_amo_size;
  reg  [    N*64-1:0] core_req_amo_data;
  reg  [       N-1:0] core_snp_credit;
  reg  [       N-1:0] core_srsp_valid;
  reg  [     N*3-1:0] core_srsp_opcode;
  reg  [  N*LA_W-1:0] core_srsp_addr;
  reg  [     N*8-1:0] core_srsp_stag;
  reg  [     N*6-1:0] core_srsp_txn;
  reg  [       N-1:0] core_srsp_last;
  reg  [N*BEAT_W-1:0] core_srsp_data;
  reg  [       N-1:0] core_rsp_credit;
  reg  [       N-1:0] core_ack_valid;
  reg  [     N*7-1:0] core_ack_ctag;
  reg  [       P-1:0] mem_axi_rvalid;
  reg  [     P*6-1:0] mem_axi_rid;
  reg  [P*BEAT_W-1:0] mem_axi_rdata;
  reg  [       P-1:0] mem_axi_rlast;
  reg  [       P-1:0] mem_axi_bvalid;
  reg  [     P*6-1:0] mem_axi_bid;
  reg                 apb_psel;
  reg                 apb_penable;
  reg  [        11:0] apb_paddr;

  // DESIGN OUTPUTS
  wire                irq;
  wire [       N-1:0] core_link_l2_ready;
  wire [       N-1:0] core_req_credit;
  wire [       N-1:0] core_snp_valid;
  wire [       N-1:0] core_snp_opcode;
  wire [  N*LA_W-1:0] core_snp_addr;
  wire [     N*8-1:0] core_snp_stag;
  wire [       N-1:0] core_srsp_credit;
  wire [       N-1:0] core_rsp_valid;
  wire [     N*3-1:0] core_rsp_opcode;
  wire [     N*2-1:0] core_rsp_status;
  wire [     N*6-1:0] core_rsp_txn;
  wire [     N*7-1:0] core_rsp_ctag;
  wire [       N-1:0] core_rsp_half;
  wire [       N-1:0] core_rsp_last;
  wire [N*BEAT_W-1:0] core_rsp_data;
  wire [       N-1:0] core_ack_credit;
  wire [       P-1:0] mem_axi_awvalid;
  wire [     P*6-1:0] mem_axi_awid;
  wire [    P*44-1:0] mem_axi_awaddr;
  wire [     P*8-1:0] mem_axi_awlen;
  wire [     P*3-1:0] mem_axi_awsize;
  wire [     P*2-1:0] mem_axi_awburst;
  wire [     P*4-1:0] mem_axi_awcache;
  wire [     P*3-1:0] mem_axi_awprot;
  wire [       P-1:0] mem_axi_wvalid;
  wire [P*BEAT_W-1:0] mem_axi_wdata;
  wire [    P*32-1:0] mem_axi_wstrb;
  wire [       P-1:0] mem_axi_wlast;
  wire [       P-1:0] mem_axi_bready;
  wire [       P-1:0] mem_axi_arvalid;
  wire [     P*6-1:0] mem_axi_arid;
  wire [    P*44-1:0] mem_axi_araddr;
  wire [     P*8-1:0] mem_axi_arlen;
  wire [     P*3-1:0] mem_axi_arsize;
  wire [     P*2-1:0] mem_axi_arburst;
  wire [     P*4-1:0] mem_axi_arcache;
  wire [     P*3-1:0] mem_axi_arprot;
  wire [       P-1:0] mem_axi_rready;
  wire                io_axi_awready;
  wire                io_axi_wready;
  wire                io_axi_bvalid;
  wire [         5:0] io_axi_bid;
  wire [         1:0] io_axi_bresp;
  wire                io_axi_arready;
  wire                io_axi_rvalid;
  wire [         5:0] io_axi_rid;
  wire [  BEAT_W-1:0] io_axi_rdata;
  wire [         1:0] io_axi_rresp;
  wire                io_axi_rlast;
  wire [        31:0] apb_prdata;
  wire                apb_pready;
  wire                apb_pslverr;

  cl2_top dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .irq                 (irq),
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
      .mem_axi_awready     ({P{1'b1}}),
      .mem_axi_awid        (mem_axi_awid),
      .mem_axi_awaddr      (mem_axi_awaddr),
      .mem_axi_awlen       (mem_axi_awlen),
      .mem_axi_awsize      (mem_axi_awsize),
      .mem_axi_awburst     (mem_axi_awburst),
      .mem_axi_awcache     (mem_axi_awcache),
      .mem_axi_awprot      (mem_axi_awprot),
      .mem_axi_wvalid      (mem_axi_wvalid),
      .mem_axi_wready      ({P{1'b1}}),
      .mem_axi_wdata       (mem_axi_wdata),
      .mem_axi_wstrb       (mem_axi_wstrb),
      .mem_axi_wlast       (mem_axi_wlast),
      .mem_axi_bvalid      (mem_axi_bvalid),
      .mem_axi_bready      (mem_axi_bready),
      .mem_axi_bid         (mem_axi_bid),
      .mem_axi_bresp       ({P{2'b00}}),
      .mem_axi_arvalid     (mem_axi_arvalid),
      .mem_axi_arready     ({P{1'b1}}),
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
      .mem_axi_rresp       ({P{2'b00}}),
      .mem_axi_rlast       (mem_axi_rlast),
      .io_axi_awvalid      (1'b0),
      .io_axi_awready      (io_axi_awready),
      .io_axi_awid         (6'd0),
      .io_axi_awaddr       (44'd0),
      .io_axi_awlen        (8'd0),
      .io_axi_awsize       (3'd5),
      .io_axi_awburst      (2'd1),
      .io_axi_awlock       (1'b0),
      .io_axi_awcache      (4'd0),
      .io_axi_awprot       (3'd0),
      .io_axi_wvalid       (1'b0),
      .io_axi_wready       (io_axi_wready),
      .io_axi_wdata        ({BEAT_W{1'b0}}),
      .io_axi_wstrb        (32'd0),
      .io_axi_wlast        (1'b0),
      .io_axi_bvalid       (io_axi_bvalid),
      .io_axi_bready       (1'b1),
      .io_axi_bid          (io_axi_bid),
      .io_axi_bresp        (io_axi_bresp),
      .io_axi_arvalid      (1'b0),
      .io_axi_arready      (io_axi_arready),
      .io_axi_arid         (6'd0),
      .io_axi_araddr       (44'd0),
      .io_axi_arlen        (8'd0),
      .io_axi_arsize       (3'd5),
      .io_axi_arburst      (2'd1),
      .io_axi_arlock       (1'b0),
      .io_axi_arcache      (4'd0),
      .io_axi_arprot       (3'd0),
      .io_axi_rvalid       (io_axi_rvalid),
      .io_axi_rready       (1'b1),
      .io_axi_rid          (io_axi_rid),
      .io_axi_rdata        (io_axi_rdata),
      .io_axi_rresp        (io_axi_rresp),
      .io_axi_rlast        (io_axi_rlast),
      .apb_psel            (apb_psel),
      .apb_penable         (apb_penable),
      .apb_pwrite          (1'b0),
      .apb_paddr           (apb_paddr),
      .apb_pwdata          (32'd0),
      .apb_pstrb           (4'd0),
      .apb_pprot           (3'd0),
      .apb_prdata          (apb_prdata),
      .apb_pready          (apb_pready),
      .apb_pslverr         (apb_pslverr)
  );

  // The RTL run sets the geometry here. The netlist has it built in.
`ifdef GATE_TB_RTL
  defparam dut.BANKS = BANKS;
  defparam dut.SETS = SETS;
  defparam dut.HAS_IO = HAS_IO;
`endif

  // MEMORY CONTENTS
  // Word k of the half at byte address a holds a + k, so a beat in the
  // wrong half or of the wrong line shows.
  function [BEAT_W-1:0] half_data;
    input [43:0] address;
    integer k;
    begin
      for (k = 0; k < 8; k = k + 1) begin
        half_data[k*32+:32] = address[37:6] * 2 + address[5] + k * 32'h01010101;
      end
    end
  endfunction

  // CHECK HELPERS
  integer errors = 0;
  integer checks = 0;
  integer cycle = 0;

  task check;
    input condition;
    input [8*80-1:0] what;
    begin
      checks = checks + 1;
      if (condition !== 1'b1) begin
        errors = errors + 1;
        if (errors <= 20) $display("cycle %0d: FAIL %0s", cycle, what);
      end
    end
  endtask

  // CONTROL OUTPUTS
  // Every valid, ready and credit output, and every field that qualifies a
  // transfer while its valid is high.
  wire [N*6-1:0] core_controls = {
    core_link_l2_ready, core_req_credit, core_snp_valid, core_srsp_credit, core_rsp_valid,
    core_ack_credit
  };
  wire [P*5-1:0] mem_controls = {
    mem_axi_awvalid, mem_axi_wvalid, mem_axi_bready, mem_axi_arvalid, mem_axi_rready
  };
  wire [6:0] io_controls = {
    io_axi_awready, io_axi_wready, io_axi_bvalid, io_axi_arready, io_axi_rvalid, irq,
    apb_pready
  };

  reg in_reset = 1'b0;
  reg check_known = 1'b0;
  integer c;
  integer p;

  always @(negedge clk) begin
    if (check_known) begin
      check(^core_controls !== 1'bx, "core port control output unknown");
      check(^mem_controls !== 1'bx, "AXI master control output unknown");
      check(^io_controls !== 1'bx, "I/O, APB or interrupt output unknown");
      check(!apb_psel || ^apb_pslverr !== 1'bx, "PSLVERR unknown in an access");
      for (c = 0; c < N; c = c + 1) begin
        if (core_rsp_valid[c] === 1'b1) begin
          check(^{core_rsp_opcode[c*3+:3], core_rsp_status[c*2+:2], core_rsp_txn[c*6+:6],
                  core_rsp_ctag[c*7+:7], core_rsp_half[c], core_rsp_last[c]} !== 1'bx,
                "RSP fields unknown");
        end
        if (core_snp_valid[c] === 1'b1) begin
          check(^{core_snp_opcode[c], core_snp_addr[c*LA_W+:LA_W], core_snp_stag[c*8+:8]} !== 1'bx,
                "SNP fields unknown");
        end
      end
      for (p = 0; p < P; p = p + 1) begin
        if (mem_axi_arvalid[p] === 1'b1) begin
          check(^{mem_axi_arid[p*6+:6], mem_axi_araddr[p*44+:44], mem_axi_arlen[p*8+:8],
                  mem_axi_arsize[p*3+:3], mem_axi_arburst[p*2+:2]} !== 1'bx, "AR fields unknown");
        end
        if (mem_axi_awvalid[p] === 1'b1) begin
          check(^{mem_axi_awid[p*6+:6], mem_axi_awaddr[p*44+:44], mem_axi_awlen[p*8+:8],
                  mem_axi_awsize[p*3+:3], mem_axi_awburst[p*2+:2]} !== 1'bx, "AW fields unknown");
        end
        if (mem_axi_wvalid[p] === 1'b1) begin
          check(^{mem_axi_wstrb[p*32+:32], mem_axi_wlast[p]} !== 1'bx, "W fields unknown");
        end
      end
      if (io_axi_bvalid === 1'b1) check(^{io_axi_bid, io_axi_bresp} !== 1'bx, "I/O B fields unknown");
      if (io_axi_rvalid === 1'b1) begin
        check(^{io_axi_rid, io_axi_rresp, io_axi_rlast} !== 1'bx, "I/O R fields unknown");
      end
    end

    // Every listed output is low while the block is in reset, except the
    // ready outputs of an unused memory port, which are tied high.
    if (in_reset) begin
      check(core_controls === {N * 6{1'b0}}, "core port output not low in reset");
      for (p = 0; p < P; p = p + 1) begin
        if (p < BANKS) begin
          check({mem_axi_awvalid[p], mem_axi_wvalid[p], mem_axi_bready[p], mem_axi_arvalid[p],
                 mem_axi_rready[p]} === 5'b00000, "AXI master output not low in reset");
        end else begin
          check({mem_axi_awvalid[p], mem_axi_wvalid[p], mem_axi_bready[p], mem_axi_arvalid[p],
                 mem_axi_rready[p]} === 5'b00101, "unused AXI master port not idle in reset");
        end
      end
      check(io_controls === 7'd0, "I/O, APB or interrupt output not low in reset");
    end
  end

  // CORE MODELS
  // Each core hands out four SNP and four RSP credits at link-up, answers
  // every snoop without data, returns the credits it is given back and
  // acknowledges every grant.
  localparam integer SNP_CREDITS = 4;
  localparam integer RSP_CREDITS = 4;

  integer snp_to_give[0:N-1];
  integer rsp_to_give[0:N-1];
  integer req_credits[0:N-1];
  integer srsp_credits[0:N-1];
  integer ack_credits[0:N-1];
  reg snp_pending[0:N-1];
  reg [7:0] snp_pending_stag[0:N-1];
  reg [LA_W-1:0] snp_pending_addr[0:N-1];
  reg snp_pending_op[0:N-1];
  reg [6:0] ack_pending_ctag[0:N-1];
  reg ack_pending[0:N-1];

  // Expected response of each core
  reg expect_valid[0:N-1];
  reg [43:0] expect_addr[0:N-1];
  reg [5:0] expect_txn[0:N-1];
  reg [2:0] expect_opcode[0:N-1];
  integer expect_beat[0:N-1];
  integer responses[0:N-1];

  // MEMORY MODEL
  // Port p answers its reads in order, four cycles after the AR, and takes
  // every write at once.
  localparam integer READ_LATENCY = 4;
  localparam integer QUEUE = 16;

  reg [43:0] read_addr[0:P-1][0:QUEUE-1];
  reg [5:0] read_id[0:P-1][0:QUEUE-1];
  integer read_due[0:P-1][0:QUEUE-1];
  integer read_head[0:P-1];
  integer read_tail[0:P-1];
  integer read_beat[0:P-1];
  integer reads[0:P-1];
  reg [5:0] write_id[0:P-1][0:QUEUE-1];
  integer write_head[0:P-1];
  integer write_tail[0:P-1];
  integer writes[0:P-1];

  // Inputs for the next cycle, applied one time step after the clock edge
  reg [N-1:0] next_snp_credit;
  reg [N-1:0] next_rsp_credit;
  reg [N-1:0] next_srsp_valid;
  reg [N-1:0] next_ack_valid;
  reg [P-1:0] next_rvalid;
  reg [P-1:0] next_bvalid;
  reg [N*3-1:0] next_srsp_opcode;
  reg [N*LA_W-1:0] next_srsp_addr;
  reg [N*8-1:0] next_srsp_stag;
  reg [N*7-1:0] next_ack_ctag;
  reg [P*6-1:0] next_rid;
  reg [P*BEAT_W-1:0] next_rdata;
  reg [P-1:0] next_rlast;
  reg [P*6-1:0] next_bid;
  reg [P-1:0] rvalid_held;
  reg [P-1:0] bvalid_held;

  integer slot;

  always @(negedge clk) begin
    if (!in_reset && check_known) begin
      next_snp_credit = {N{1'b0}};
      next_rsp_credit = {N{1'b0}};
      next_srsp_valid = {N{1'b0}};
      next_ack_valid  = {N{1'b0}};

      for (c = 0; c < N; c = c + 1) begin

        // Credits from the L2
        if (core_req_credit[c] === 1'b1) req_credits[c] = req_credits[c] + 1;
        if (core_srsp_credit[c] === 1'b1) srsp_credits[c] = srsp_credits[c] + 1;
        if (core_ack_credit[c] === 1'b1) ack_credits[c] = ack_credits[c] + 1;

        // Snoops
        if (core_snp_valid[c] === 1'b1) begin
          check(!snp_pending[c], "second snoop before the first was answered");
          snp_pending[c] = 1'b1;
          snp_pending_stag[c] = core_snp_stag[c*8+:8];
          snp_pending_addr[c] = core_snp_addr[c*LA_W+:LA_W];
          snp_pending_op[c] = core_snp_opcode[c];
          next_snp_credit[c] = 1'b1;
        end else if (core_link_l2_ready[c] === 1'b1 && snp_to_give[c] > 0) begin
          next_snp_credit[c] = 1'b1;
          snp_to_give[c] = snp_to_give[c] - 1;
        end
        if (snp_pending[c] && srsp_credits[c] > 0) begin
          next_srsp_valid[c] = 1'b1;
          next_srsp_opcode[c*3+:3] = snp_pending_op[c] ? 3'd0 : 3'd1;  // SnpRespI, SnpRespS
          next_srsp_addr[c*LA_W+:LA_W] = snp_pending_addr[c];
          next_srsp_stag[c*8+:8] = snp_pending_stag[c];
          srsp_credits[c] = srsp_credits[c] - 1;
          snp_pending[c] = 1'b0;
        end

        // Responses
        if (core_rsp_valid[c] === 1'b1) begin
          check(expect_valid[c], "response without a request");
          check(core_rsp_opcode[c*3+:3] === expect_opcode[c], "response opcode");
          check(core_rsp_status[c*2+:2] === 2'd0, "response status not OKAY");
          check(core_rsp_txn[c*6+:6] === expect_txn[c], "response transaction ID");
          check(core_rsp_half[c] === (expect_addr[c][5] ^ (expect_beat[c] == 1)),
                "critical half not first");
          check(core_rsp_last[c] === (expect_beat[c] == 1), "last beat flag");
          check(core_rsp_data[c*BEAT_W+:BEAT_W] === half_data({expect_addr[c][43:6], core_rsp_half[c], 5'd0}),
                "response data");
          if (expect_beat[c] == 1) begin
            expect_valid[c] = 1'b0;
            next_rsp_credit[c] = 1'b1;
            ack_pending[c] = 1'b1;
            ack_pending_ctag[c] = core_rsp_ctag[c*7+:7];
            responses[c] = responses[c] + 1;
            $display("cycle %0d: core %0d response %0d done", cycle, c, responses[c]);
          end
          expect_beat[c] = expect_beat[c] + 1;
        end else if (core_link_l2_ready[c] === 1'b1 && rsp_to_give[c] > 0) begin
          next_rsp_credit[c] = 1'b1;
          rsp_to_give[c] = rsp_to_give[c] - 1;
        end
        if (ack_pending[c] && ack_credits[c] > 0) begin
          next_ack_valid[c] = 1'b1;
          next_ack_ctag[c*7+:7] = ack_pending_ctag[c];
          ack_credits[c] = ack_credits[c] - 1;
          ack_pending[c] = 1'b0;
        end
      end

      // Memory ports
      for (p = 0; p < P; p = p + 1) begin
        if (mem_axi_arvalid[p] === 1'b1) begin
          check(mem_axi_arlen[p*8+:8] === 8'd1 && mem_axi_arsize[p*3+:3] === 3'd5 &&
                mem_axi_arburst[p*2+:2] === 2'd2, "AR burst fields");
          read_addr[p][read_tail[p]%QUEUE] = mem_axi_araddr[p*44+:44];
          read_id[p][read_tail[p]%QUEUE] = mem_axi_arid[p*6+:6];
          read_due[p][read_tail[p]%QUEUE] = cycle + READ_LATENCY;
          read_tail[p] = read_tail[p] + 1;
          reads[p] = reads[p] + 1;
        end
        if (rvalid_held[p] && mem_axi_rready[p] === 1'b1) begin
          rvalid_held[p] = 1'b0;
          if (read_beat[p] == 1) begin
            read_beat[p] = 0;
            read_head[p] = read_head[p] + 1;
          end else begin
            read_beat[p] = 1;
          end
        end
        if (!rvalid_held[p] && read_head[p] != read_tail[p] &&
            read_due[p][read_head[p]%QUEUE] <= cycle) begin
          slot = read_head[p] % QUEUE;
          rvalid_held[p] = 1'b1;
          next_rid[p*6+:6] = read_id[p][slot];
          next_rdata[p*BEAT_W+:BEAT_W] = half_data(read_addr[p][slot] ^ (read_beat[p] << 5));
          next_rlast[p] = read_beat[p] == 1;
        end
        if (mem_axi_awvalid[p] === 1'b1) begin
          write_id[p][write_tail[p]%QUEUE] = mem_axi_awid[p*6+:6];
          write_tail[p] = write_tail[p] + 1;
        end
        if (bvalid_held[p] && mem_axi_bready[p] === 1'b1) begin
          bvalid_held[p] = 1'b0;
          write_head[p] = write_head[p] + 1;
        end
        if (mem_axi_wvalid[p] === 1'b1 && mem_axi_wlast[p] === 1'b1) writes[p] = writes[p] + 1;
        if (!bvalid_held[p] && write_head[p] < write_tail[p] && write_head[p] < writes[p]) begin
          bvalid_held[p] = 1'b1;
          next_bid[p*6+:6] = write_id[p][write_head[p]%QUEUE];
        end
      end
      next_rvalid = rvalid_held;
      next_bvalid = bvalid_held;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    #1;
    if (!in_reset && check_known) begin
      core_snp_credit <= next_snp_credit;
      core_rsp_credit <= next_rsp_credit;
      core_srsp_valid <= next_srsp_valid;
      core_ack_valid  <= next_ack_valid;
      mem_axi_rvalid  <= next_rvalid;
      mem_axi_bvalid  <= next_bvalid;
      core_srsp_opcode <= next_srsp_opcode;
      core_srsp_addr <= next_srsp_addr;
      core_srsp_stag <= next_srsp_stag;
      core_ack_ctag <= next_ack_ctag;
      mem_axi_rid <= next_rid;
      mem_axi_rdata <= next_rdata;
      mem_axi_rlast <= next_rlast;
      mem_axi_bid <= next_bid;
    end
  end

  // STIMULUS HELPERS
  task send_request;
    input integer core;
    input [1:0] opcode;
    input [43:0] address;
    input [5:0] txn;
    input [2:0] response;
    begin
      while (req_credits[core] == 0) @(posedge clk);
      @(posedge clk);
      #1;
      req_credits[core] = req_credits[core] - 1;
      core_req_valid[core] = 1'b1;
      core_req_opcode[core*2+:2] = opcode;
      core_req_addr[core*44+:44] = address;
      core_req_txn[core*6+:6] = txn;
      expect_valid[core] = 1'b1;
      expect_addr[core] = address;
      expect_txn[core] = txn;
      expect_opcode[core] = response;
      expect_beat[core] = 0;
      @(posedge clk);
      #1;
      core_req_valid[core] = 1'b0;
    end
  endtask

  task wait_response;
    input integer core;
    input integer count;
    integer limit;
    begin
      limit = cycle + 400;
      while (responses[core] < count && cycle < limit) @(posedge clk);
      check(responses[core] >= count, "response within 400 cycles");
    end
  endtask

  task apb_read;
    input [11:0] address;
    output [31:0] value;
    integer limit;
    begin
      @(posedge clk);
      #1;
      apb_psel = 1'b1;
      apb_penable = 1'b0;
      apb_paddr = address;
      @(posedge clk);
      #1;
      apb_penable = 1'b1;
      limit = cycle + 8;
      @(negedge clk);
      while (apb_pready !== 1'b1 && cycle < limit) @(negedge clk);
      check(apb_pready === 1'b1, "APB access completes");
      check(apb_pslverr === 1'b0, "APB read answered with PSLVERR");
      value = apb_prdata;
      @(posedge clk);
      #1;
      apb_psel = 1'b0;
      apb_penable = 1'b0;
    end
  endtask

  // TEST
  reg [31:0] value;
  integer reset_end;

  initial begin
    core_link_core_ready = {N{1'b1}};
    core_req_valid = {N{1'b0}};
    core_req_opcode = {N * 2{1'b0}};
    core_req_addr = {N * 44{1'b0}};
    core_req_txn = {N * 6{1'b0}};
    core_req_amo_op = {N * 4{1'b0}};
    core_req_amo_size = {N{1'b0}};
    core_req_amo_data = {N * 64{1'b0}};
    core_snp_credit = {N{1'b0}};
    core_srsp_valid = {N{1'b0}};
    core_srsp_opcode = {N * 3{1'b0}};
    core_srsp_addr = {N * LA_W{1'b0}};
    core_srsp_stag = {N * 8{1'b0}};
    core_srsp_txn = {N * 6{1'b0}};
    core_srsp_last = {N{1'b1}};
    core_srsp_data = {N * BEAT_W{1'b0}};
    core_rsp_credit = {N{1'b0}};
    core_ack_valid = {N{1'b0}};
    core_ack_ctag = {N * 7{1'b0}};
    mem_axi_rvalid = {P{1'b0}};
    mem_axi_rid = {P * 6{1'b0}};
    mem_axi_rdata = {P * BEAT_W{1'b0}};
    mem_axi_rlast = {P{1'b0}};
    mem_axi_bvalid = {P{1'b0}};
    mem_axi_bid = {P * 6{1'b0}};
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_paddr = 12'd0;
    for (c = 0; c < N; c = c + 1) begin
      snp_to_give[c] = SNP_CREDITS;
      rsp_to_give[c] = RSP_CREDITS;
      req_credits[c] = 0;
      srsp_credits[c] = 0;
      ack_credits[c] = 0;
      snp_pending[c] = 1'b0;
      ack_pending[c] = 1'b0;
      expect_valid[c] = 1'b0;
      expect_beat[c] = 0;
      responses[c] = 0;
    end
    for (p = 0; p < P; p = p + 1) begin
      read_head[p] = 0;
      read_tail[p] = 0;
      read_beat[p] = 0;
      reads[p] = 0;
      write_head[p] = 0;
      write_tail[p] = 0;
      writes[p] = 0;
    end
    rvalid_held = {P{1'b0}};
    bvalid_held = {P{1'b0}};
    next_srsp_opcode = core_srsp_opcode;
    next_srsp_addr = core_srsp_addr;
    next_srsp_stag = core_srsp_stag;
    next_ack_ctag = core_ack_ctag;
    next_rid = mem_axi_rid;
    next_rdata = mem_axi_rdata;
    next_rlast = mem_axi_rlast;
    next_bid = mem_axi_bid;

    // RESET
    // Every flop starts unknown. The reset is asserted after three clock
    // edges with rst_n unknown and held for eight cycles.
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b0;
    #1 in_reset = 1'b1;
    check_known = 1'b1;
    repeat (8) @(posedge clk);
    #2 rst_n = 1'b1;
    @(posedge clk);
    #1 in_reset = 1'b0;
    reset_end = cycle;

    // TAG INITIALIZATION AND REGISTERS
    value = 32'd0;
    while (value[0] !== 1'b1 && cycle < reset_end + SETS + 40) apb_read(12'h00c, value);
    check(value[0] === 1'b1, "STATUS.INIT_DONE within SETS + 40 cycles");
    apb_read(12'h000, value);
    check(value === ID_VALUE, "ID register");
    apb_read(12'h008, value);
    check(value === BUILD_VALUE, "BUILD register");

    // MISS, FILL AND SNOOPED HIT
    // Core 0 misses on line A and gets it unique from memory. Core 1 then
    // reads line A, core 0 is snooped and answers SnpRespS without data,
    // and core 1 gets the L2 copy. Core 0 then misses on line B.
    send_request(0, 2'd0, LINE_A, 6'd5, 3'd1);
    wait_response(0, 1);
    check(reads[0] == 1, "one memory read for the miss on line A");
    send_request(1, 2'd0, LINE_A, 6'd9, 3'd0);
    wait_response(1, 1);
    check(reads[0] == 1, "no memory read for the hit on line A");
    send_request(0, 2'd1, LINE_B, 6'd17, 3'd1);
    wait_response(0, 2);
    check(reads[0] == 2, "one memory read for the miss on line B");
    repeat (20) @(posedge clk);
    check(reads[1] == 0, "no read on the unused memory port");
    check(writes[0] + writes[1] == 0, "no memory write");

    $display("gate_tb: %0d checks, %0d errors, %0d cycles", checks, errors, cycle);
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

  initial begin
    #(CYCLE_LIMIT * 10);
    $display("gate_tb: timed out at cycle %0d", cycle);
    $display("0 passed, 1 failed");
    $finish;
  end

endmodule
