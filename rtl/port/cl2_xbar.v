// Crossbar between the request sources and the banks.
module cl2_xbar #(
    parameter integer BANKS = 4
) (
    clk,
    rst_n,
    adp_req_valid,
    adp_req_head,
    adp_req_alloc,
    adp_req_opcode,
    adp_req_addr,
    adp_req_txn,
    adp_req_amo_op,
    adp_req_amo_size,
    adp_req_amo_data,
    iop_req_valid,
    iop_req_opcode,
    iop_req_addr,
    iop_req_txn,
    iop_req_wdata,
    iop_req_wstrb,
    xbar_req_grant,
    pf_req_valid,
    pf_req_opcode,
    pf_req_addr,
    pf_req_core,
    xbar_pf_grant,
    bank_req_open,
    bank_src_ok,
    xbar_req_valid,
    xbar_req_src,
    xbar_req_opcode,
    xbar_req_addr,
    xbar_req_txn,
    xbar_req_amo_op,
    xbar_req_amo_size,
    xbar_req_amo_data,
    xbar_req_wdata,
    xbar_req_wstrb,
    bank_rspd_valid,
    bank_rspd_dest,
    xbar_rspd_valid,
    bank_rspc_valid,
    bank_rspc_dest,
    xbar_rspc_valid,
    adp_rsp_free,
    adp_wback_free,
    iop_rsp_free,
    xbar_rsp_free,
    xbar_wback_free,
    bank_snp_valid,
    bank_snp_core,
    adp_snp_ready,
    xbar_snp_ready,
    xbar_snp_valid,
    adp_srsp_valid,
    adp_srsp_bank,
    adp_srsp_opcode,
    adp_srsp_addr,
    adp_srsp_stag,
    adp_srsp_txn,
    adp_srsp_last,
    adp_srsp_data,
    xbar_srsp_take,
    bank_srsp_ready,
    xbar_srsp_valid,
    xbar_srsp_core,
    xbar_srsp_opcode,
    xbar_srsp_addr,
    xbar_srsp_stag,
    xbar_srsp_txn,
    xbar_srsp_last,
    xbar_srsp_data,
    adp_ack_valid,
    adp_ack_ctag,
    xbar_ack_valid,
    xbar_ack_tracker
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, each unit uses a few
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NCORE = CL2_NCORE;
  localparam integer NSRC = CL2_NSRC;
  localparam integer NREQ = NCORE + 1;  // sources granted on xbar_req_grant and answered
  localparam integer SRC_IO = NCORE;
  localparam integer SRC_PF = NCORE + 1;
  localparam integer POOL = CL2_REQ_CREDITS;
  localparam integer POOL_W = 2;
  localparam [2*POOL_W-1:0] POOL_STRIDE = POOL[2*POOL_W-1:0];
  localparam integer CORE_W = CL2_CORE_W;
  localparam integer SRC_W = CL2_SRC_W;
  localparam integer BANK_ID_W = CL2_BANK_ID_W;
  localparam integer OP_W = CL2_REQ_OP_W;
  localparam integer BOP_W = CL2_BOP_W;
  localparam integer PA_W = CL2_PA_W;
  localparam integer TXN_W = CL2_TXN_W;
  localparam integer AOP_W = CL2_AMO_OP_W;
  localparam integer AMO_W = CL2_AMO_W;
  localparam integer SOP_W = CL2_SRSP_OP_W;
  localparam integer LA_W = CL2_LA_W;
  localparam integer STAG_W = CL2_STAG_W;
  localparam integer BEAT_W = CL2_BEAT_W;
  localparam integer CTAG_W = CL2_CTAG_W;
  localparam integer TRK_W = CL2_TRACKER_W;
  localparam integer LINE_W = CL2_LINE_W;
  localparam integer STRB_W = CL2_STRB_W;

  input wire clk;
  input wire rst_n;

  // REQUEST HEADS FROM THE ADAPTERS
  input wire [NCORE*BANKS-1:0] adp_req_valid;
  input wire [NCORE*BANKS*POOL_W-1:0] adp_req_head;
  input wire [NCORE*POOL-1:0] adp_req_alloc;
  input wire [NCORE*BANKS*OP_W-1:0] adp_req_opcode;
  input wire [NCORE*BANKS*PA_W-1:0] adp_req_addr;
  input wire [NCORE*BANKS*TXN_W-1:0] adp_req_txn;
  input wire [NCORE*BANKS*AOP_W-1:0] adp_req_amo_op;
  input wire [NCORE*BANKS-1:0] adp_req_amo_size;
  input wire [NCORE*BANKS*AMO_W-1:0] adp_req_amo_data;
  output wire [NREQ*BANKS-1:0] xbar_req_grant;  // [s*BANKS+b], the I/O port is source 8

  // REQUEST HEADS FROM THE I/O PORT
  input wire [BANKS-1:0] iop_req_valid;
  input wire [BANKS*BOP_W-1:0] iop_req_opcode;
  input wire [BANKS*PA_W-1:0] iop_req_addr;
  input wire [BANKS*TXN_W-1:0] iop_req_txn;
  input wire [BANKS*LINE_W-1:0] iop_req_wdata;
  input wire [BANKS*STRB_W-1:0] iop_req_wstrb;

  // REQUEST HEADS FROM THE PREFETCHER
  input wire [BANKS-1:0] pf_req_valid;
  input wire [BANKS*BOP_W-1:0] pf_req_opcode;
  input wire [BANKS*PA_W-1:0] pf_req_addr;
  input wire [BANKS*CORE_W-1:0] pf_req_core;
  output wire [BANKS-1:0] xbar_pf_grant;

  // REQUESTS TO THE BANKS
  input wire [BANKS-1:0] bank_req_open;
  input wire [BANKS*NSRC-1:0] bank_src_ok;
  output wire [BANKS-1:0] xbar_req_valid;
  output reg [BANKS*SRC_W-1:0] xbar_req_src;
  output reg [BANKS*BOP_W-1:0] xbar_req_opcode;
  output reg [BANKS*PA_W-1:0] xbar_req_addr;
  output reg [BANKS*TXN_W-1:0] xbar_req_txn;
  output reg [BANKS*AOP_W-1:0] xbar_req_amo_op;
  output reg [BANKS-1:0] xbar_req_amo_size;
  output reg [BANKS*AMO_W-1:0] xbar_req_amo_data;
  output reg [BANKS*LINE_W-1:0] xbar_req_wdata;
  output reg [BANKS*STRB_W-1:0] xbar_req_wstrb;

  // RESPONSES
  input wire [BANKS-1:0] bank_rspd_valid;
  input wire [BANKS*SRC_W-1:0] bank_rspd_dest;
  output reg [NREQ*BANKS-1:0] xbar_rspd_valid;
  input wire [BANKS-1:0] bank_rspc_valid;
  input wire [BANKS*SRC_W-1:0] bank_rspc_dest;
  output reg [NREQ*BANKS-1:0] xbar_rspc_valid;
  input wire [NCORE*BANKS-1:0] adp_rsp_free;
  input wire [NCORE*BANKS-1:0] adp_wback_free;
  input wire [BANKS-1:0] iop_rsp_free;
  output reg [BANKS*NSRC-1:0] xbar_rsp_free;
  output reg [BANKS*NCORE-1:0] xbar_wback_free;

  // SNOOPS
  input wire [BANKS-1:0] bank_snp_valid;
  input wire [BANKS*CORE_W-1:0] bank_snp_core;
  input wire [NCORE*BANKS-1:0] adp_snp_ready;
  output reg [BANKS*NCORE-1:0] xbar_snp_ready;
  output reg [NCORE*BANKS-1:0] xbar_snp_valid;

  // SNOOP RESPONSES
  input wire [NCORE-1:0] adp_srsp_valid;
  input wire [NCORE*BANK_ID_W-1:0] adp_srsp_bank;
  input wire [NCORE*SOP_W-1:0] adp_srsp_opcode;
  input wire [NCORE*LA_W-1:0] adp_srsp_addr;
  input wire [NCORE*STAG_W-1:0] adp_srsp_stag;
  input wire [NCORE*TXN_W-1:0] adp_srsp_txn;
  input wire [NCORE-1:0] adp_srsp_last;
  input wire [NCORE*BEAT_W-1:0] adp_srsp_data;
  output reg [NCORE-1:0] xbar_srsp_take;
  input wire [BANKS*NCORE-1:0] bank_srsp_ready;
  output reg [BANKS-1:0] xbar_srsp_valid;
  output reg [BANKS*CORE_W-1:0] xbar_srsp_core;
  output reg [BANKS*SOP_W-1:0] xbar_srsp_opcode;
  output reg [BANKS*LA_W-1:0] xbar_srsp_addr;
  output reg [BANKS*STAG_W-1:0] xbar_srsp_stag;
  output reg [BANKS*TXN_W-1:0] xbar_srsp_txn;
  output reg [BANKS-1:0] xbar_srsp_last;
  output reg [BANKS*BEAT_W-1:0] xbar_srsp_data;

  // COMPLETION ACKS
  input wire [NCORE-1:0] adp_ack_valid;
  input wire [NCORE*CTAG_W-1:0] adp_ack_ctag;
  output reg [BANKS*NCORE-1:0] xbar_ack_valid;
  output reg [BANKS*NCORE*TRK_W-1:0] xbar_ack_tracker;

  wire [BANKS*NSRC*NSRC-1:0] bank_src_older;
  wire [BANKS*NSRC-1:0] arb_req_valid;
  wire [BANKS*NSRC-1:0] arb_grant;

  reg [BANKS-1:0] io_valid_q;
  reg [BANKS-1:0] io_grant_q;
  wire [BANKS-1:0] io_new;  // a new I/O head is on view
  reg [BANKS*NCORE*POOL-1:0] entry_before_io;  // [(b*NCORE+c)*POOL+e] entry e of core c arrived first

  reg [BANKS-1:0] srsp_go;  // a beat is taken for the bank in this cycle
  reg [BANKS-1:0] srsp_more;  // that beat is beat 0 of a two-beat message
  reg [BANKS*CORE_W-1:0] srsp_core_q;
  reg [BANKS*CORE_W-1:0] srsp_rr;
  reg [BANKS*NCORE-1:0] srsp_pending;  // picked one or two cycles ago
  reg [BANKS*NCORE-1:0] srsp_pending_q;
  reg [BANKS-1:0] srsp_go_next;
  reg [BANKS-1:0] srsp_more_next;
  reg [BANKS*CORE_W-1:0] srsp_core_next;
  reg [NCORE-1:0] srsp_take_next;
  reg [BANKS*NCORE-1:0] srsp_sent;
  reg [NCORE-1:0] srsp_candidate;
  reg [BANKS-1:0] srsp_start_bank;
  reg [CORE_W-1:0] srsp_pick;
  reg [CORE_W-1:0] srsp_idx;
  reg [CORE_W-1:0] sel_core;
  reg [BANKS*SOP_W-1:0] srsp_mux_opcode;
  reg [BANKS*LA_W-1:0] srsp_mux_addr;
  reg [BANKS*STAG_W-1:0] srsp_mux_stag;
  reg [BANKS*TXN_W-1:0] srsp_mux_txn;
  reg [BANKS-1:0] srsp_mux_last;
  reg [BANKS*BEAT_W-1:0] srsp_mux_data;

  genvar gb;
  genvar gs;
  genvar gt;
  genvar gi;
  genvar gj;

  // REQUEST AGE ORDER
  // One flop per pair of pool entries of two cores, set when the entry of
  // the lower core arrived first. Same-cycle arrivals count the lower core
  // as older. A bit is stale while either entry is empty and is rewritten
  // when that entry is allocated.
  generate
    for (gs = 0; gs < NCORE; gs = gs + 1) begin : g_age_row
      for (gt = gs + 1; gt < NCORE; gt = gt + 1) begin : g_age_col
        reg [POOL*POOL-1:0] row_older;  // [i*POOL+j] entry i of gs before entry j of gt

        for (gi = 0; gi < POOL; gi = gi + 1) begin : g_i
          for (gj = 0; gj < POOL; gj = gj + 1) begin : g_j
            always @(posedge clk or negedge rst_n) begin
              if (!rst_n) begin
                row_older[gi*POOL+gj] <= 1'b0;
              end else if (adp_req_alloc[gt*POOL+gj]) begin
                row_older[gi*POOL+gj] <= 1'b1;
              end else if (adp_req_alloc[gs*POOL+gi]) begin
                row_older[gi*POOL+gj] <= 1'b0;
              end
            end
          end
        end

        for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_bank
          wire [POOL_W-1:0] head_s = adp_req_head[(gs*BANKS+gb)*POOL_W+:POOL_W];
          wire [POOL_W-1:0] head_t = adp_req_head[(gt*BANKS+gb)*POOL_W+:POOL_W];
          wire [2*POOL_W-1:0] pair = {{POOL_W{1'b0}}, head_s} * POOL_STRIDE + {{POOL_W{1'b0}}, head_t};
          wire s_older = row_older[pair];
          assign bank_src_older[gb*NSRC*NSRC+gs*NSRC+gt] = s_older;
          assign bank_src_older[gb*NSRC*NSRC+gt*NSRC+gs] = !s_older;
        end
      end
    end

    // The I/O head of a bank is as old as the cycle it comes on view, and
    // an entry allocated in that cycle counts as older. The age flops load
    // at the end of that cycle, so while the head is new every core head is
    // taken as older straight from io_new.
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_io_age
      for (gs = 0; gs < NCORE; gs = gs + 1) begin : g_core
        wire [POOL_W-1:0] head = adp_req_head[(gs*BANKS+gb)*POOL_W+:POOL_W];
        wire [POOL-1:0] entries = entry_before_io[(gb*NCORE+gs)*POOL+:POOL];
        wire core_older = io_new[gb] || entries[head];
        assign bank_src_older[gb*NSRC*NSRC+gs*NSRC+SRC_IO] = core_older;
        assign bank_src_older[gb*NSRC*NSRC+SRC_IO*NSRC+gs] = !core_older;
      end
    end

    // The prefetch source is outside the age order, and its bits only
    // complete the matrix.
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_tie
      for (gs = 0; gs < NSRC; gs = gs + 1) begin : g_s
        assign bank_src_older[gb*NSRC*NSRC+gs*NSRC+gs] = 1'b0;
        if (gs < SRC_PF) begin : g_lower
          assign bank_src_older[gb*NSRC*NSRC+gs*NSRC+SRC_PF] = 1'b1;
          assign bank_src_older[gb*NSRC*NSRC+SRC_PF*NSRC+gs] = 1'b0;
        end
      end
    end
  endgenerate

  assign io_new = iop_req_valid & (~io_valid_q | io_grant_q);

  always @(posedge clk or negedge rst_n) begin : io_age
    integer b;
    integer e;

    if (!rst_n) begin
      io_valid_q      <= {BANKS{1'b0}};
      io_grant_q      <= {BANKS{1'b0}};
      entry_before_io <= {(BANKS * NCORE * POOL) {1'b0}};
    end else begin
      for (b = 0; b < BANKS; b = b + 1) begin
        io_valid_q[b] <= iop_req_valid[b];
        io_grant_q[b] <= arb_grant[b*NSRC+SRC_IO];
        for (e = 0; e < NCORE * POOL; e = e + 1) begin
          if (io_new[b]) begin
            entry_before_io[b*NCORE*POOL+e] <= 1'b1;
          end else if (adp_req_alloc[e]) begin
            entry_before_io[b*NCORE*POOL+e] <= !iop_req_valid[b];
          end
        end
      end
    end
  end

  // REQUEST ARBITERS
  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_arb
      for (gs = 0; gs < NSRC; gs = gs + 1) begin : g_src
        if (gs < NCORE) begin : g_core
          assign arb_req_valid[gb*NSRC+gs] = adp_req_valid[gs*BANKS+gb];
        end else if (gs == SRC_IO) begin : g_io
          assign arb_req_valid[gb*NSRC+gs] = iop_req_valid[gb];
        end else begin : g_pf
          assign arb_req_valid[gb*NSRC+gs] = pf_req_valid[gb];
        end
        if (gs < NREQ) begin : g_req_grant
          assign xbar_req_grant[gs*BANKS+gb] = arb_grant[gb*NSRC+gs];
        end
      end

      assign xbar_pf_grant[gb] = arb_grant[gb*NSRC+SRC_PF];

      // The prefetcher is the fill source of the arbiter. The bank's window
      // does not account for a grant already made, so no slot is opened in
      // the cycle that grant is at P0.
      cl2_req_arb #(
          .NSRC(NSRC),
          .FILL(1)
      ) u_arb (
          .clk      (clk),
          .rst_n    (rst_n),
          .req_valid(arb_req_valid[gb*NSRC+:NSRC]),
          .src_ok   (bank_src_ok[gb*NSRC+:NSRC]),
          .req_open (bank_req_open[gb] && !xbar_req_valid[gb]),
          .src_older(bank_src_older[gb*NSRC*NSRC+:NSRC*NSRC]),
          .grant    (arb_grant[gb*NSRC+:NSRC])
      );

      assign xbar_req_valid[gb] = arb_grant[gb*NSRC+:NSRC] != {NSRC{1'b0}};
    end
  endgenerate

  // P0 PAYLOAD MUX
  // Core opcodes are REQ codes, zero-extended to the bank opcode. The
  // prefetcher's core goes in the low bits of the transaction ID.
  always @(*) begin : payload_mux
    integer b;
    integer c;
    integer s;

    xbar_req_src      = {(BANKS * SRC_W) {1'b0}};
    xbar_req_opcode   = {(BANKS * BOP_W) {1'b0}};
    xbar_req_addr     = {(BANKS * PA_W) {1'b0}};
    xbar_req_txn      = {(BANKS * TXN_W) {1'b0}};
    xbar_req_amo_op   = {(BANKS * AOP_W) {1'b0}};
    xbar_req_amo_size = {BANKS{1'b0}};
    xbar_req_amo_data = {(BANKS * AMO_W) {1'b0}};
    xbar_req_wdata    = {(BANKS * LINE_W) {1'b0}};
    xbar_req_wstrb    = {(BANKS * STRB_W) {1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      for (s = 0; s < NSRC; s = s + 1) begin
        if (arb_grant[b*NSRC+s]) begin
          xbar_req_src[b*SRC_W+:SRC_W] = xbar_req_src[b*SRC_W+:SRC_W] | s[SRC_W-1:0];
        end
      end

      // Cores
      for (c = 0; c < NCORE; c = c + 1) begin
        if (arb_grant[b*NSRC+c]) begin
          xbar_req_opcode[b*BOP_W+:BOP_W] = xbar_req_opcode[b*BOP_W+:BOP_W]
              | {{(BOP_W - OP_W) {1'b0}}, adp_req_opcode[(c*BANKS+b)*OP_W+:OP_W]};
          xbar_req_addr[b*PA_W+:PA_W] = xbar_req_addr[b*PA_W+:PA_W]
              | adp_req_addr[(c*BANKS+b)*PA_W+:PA_W];
          xbar_req_txn[b*TXN_W+:TXN_W] = xbar_req_txn[b*TXN_W+:TXN_W]
              | adp_req_txn[(c*BANKS+b)*TXN_W+:TXN_W];
          xbar_req_amo_op[b*AOP_W+:AOP_W] = xbar_req_amo_op[b*AOP_W+:AOP_W]
              | adp_req_amo_op[(c*BANKS+b)*AOP_W+:AOP_W];
          xbar_req_amo_size[b] = xbar_req_amo_size[b] | adp_req_amo_size[c*BANKS+b];
          xbar_req_amo_data[b*AMO_W+:AMO_W] = xbar_req_amo_data[b*AMO_W+:AMO_W]
              | adp_req_amo_data[(c*BANKS+b)*AMO_W+:AMO_W];
        end
      end

      // I/O port
      if (arb_grant[b*NSRC+SRC_IO]) begin
        xbar_req_opcode[b*BOP_W+:BOP_W] = xbar_req_opcode[b*BOP_W+:BOP_W]
            | iop_req_opcode[b*BOP_W+:BOP_W];
        xbar_req_addr[b*PA_W+:PA_W] = xbar_req_addr[b*PA_W+:PA_W] | iop_req_addr[b*PA_W+:PA_W];
        xbar_req_txn[b*TXN_W+:TXN_W] = xbar_req_txn[b*TXN_W+:TXN_W] | iop_req_txn[b*TXN_W+:TXN_W];
        xbar_req_wdata[b*LINE_W+:LINE_W] = iop_req_wdata[b*LINE_W+:LINE_W];
        xbar_req_wstrb[b*STRB_W+:STRB_W] = iop_req_wstrb[b*STRB_W+:STRB_W];
      end

      // Prefetcher
      if (arb_grant[b*NSRC+SRC_PF]) begin
        xbar_req_opcode[b*BOP_W+:BOP_W] = xbar_req_opcode[b*BOP_W+:BOP_W]
            | pf_req_opcode[b*BOP_W+:BOP_W];
        xbar_req_addr[b*PA_W+:PA_W] = xbar_req_addr[b*PA_W+:PA_W] | pf_req_addr[b*PA_W+:PA_W];
        xbar_req_txn[b*TXN_W+:TXN_W] = xbar_req_txn[b*TXN_W+:TXN_W]
            | {{(TXN_W - CORE_W) {1'b0}}, pf_req_core[b*CORE_W+:CORE_W]};
      end
    end
  end

  // RESPONSE, SNOOP AND ACK ROUTING
  always @(*) begin : routing
    integer b;
    integer c;

    xbar_rsp_free    = {(BANKS * NSRC) {1'b0}};
    xbar_wback_free  = {(BANKS * NCORE) {1'b0}};
    xbar_ack_tracker = {(BANKS * NCORE * TRK_W) {1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      for (c = 0; c < NCORE; c = c + 1) begin
        xbar_rspd_valid[c*BANKS+b] = bank_rspd_valid[b]
            && bank_rspd_dest[b*SRC_W+:SRC_W] == c[SRC_W-1:0];
        xbar_rspc_valid[c*BANKS+b] = bank_rspc_valid[b]
            && bank_rspc_dest[b*SRC_W+:SRC_W] == c[SRC_W-1:0];
        xbar_rsp_free[b*NSRC+c] = adp_rsp_free[c*BANKS+b];
        xbar_wback_free[b*NCORE+c] = adp_wback_free[c*BANKS+b];
        xbar_snp_ready[b*NCORE+c] = adp_snp_ready[c*BANKS+b];
        xbar_snp_valid[c*BANKS+b] = bank_snp_valid[b] && adp_snp_ready[c*BANKS+b]
            && bank_snp_core[b*CORE_W+:CORE_W] == c[CORE_W-1:0];
        xbar_ack_valid[b*NCORE+c] = adp_ack_valid[c]
            && adp_ack_ctag[c*CTAG_W+TRK_W+:BANK_ID_W] == b[BANK_ID_W-1:0];
        xbar_ack_tracker[(b*NCORE+c)*TRK_W+:TRK_W] = adp_ack_ctag[c*CTAG_W+:TRK_W];
      end
      xbar_rspd_valid[SRC_IO*BANKS+b] = bank_rspd_valid[b]
          && bank_rspd_dest[b*SRC_W+:SRC_W] == SRC_IO[SRC_W-1:0];
      xbar_rspc_valid[SRC_IO*BANKS+b] = bank_rspc_valid[b]
          && bank_rspc_dest[b*SRC_W+:SRC_W] == SRC_IO[SRC_W-1:0];
      xbar_rsp_free[b*NSRC+SRC_IO] = iop_rsp_free[b];
    end
  end

  // SNOOP RESPONSE ARBITRATION
  // Three registered steps: the bank picks a core from registered offers and
  // ready levels, the take then pops the adapter's FIFO while the beat is
  // muxed into the output register, and the bank sees the beat a cycle
  // later. A bank takes one message at a time, with both beats of a data
  // message on consecutive cycles.
  //
  // A bank's ready level counts a message from the cycle after its first
  // beat reaches the bank, three cycles after the pick. The core is held
  // back from that bank for the two cycles between. A core whose FIFO is
  // read in this cycle still shows the head being taken and is not offered
  // again.
  always @(*) begin : srsp_arbiter
    integer b;
    integer c;
    integer o;

    srsp_start_bank = {BANKS{1'b0}};
    srsp_go_next    = {BANKS{1'b0}};
    srsp_more_next  = {BANKS{1'b0}};
    srsp_core_next  = srsp_core_q;
    srsp_take_next  = {NCORE{1'b0}};
    srsp_sent       = {(BANKS * NCORE) {1'b0}};
    srsp_candidate  = {NCORE{1'b0}};
    srsp_pick       = {CORE_W{1'b0}};
    srsp_idx        = {CORE_W{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      for (c = 0; c < NCORE; c = c + 1) begin
        srsp_candidate[c] = adp_srsp_valid[c] && !xbar_srsp_take[c]
            && bank_srsp_ready[b*NCORE+c] && !srsp_pending[b*NCORE+c] && !srsp_pending_q[b*NCORE+c]
            && adp_srsp_bank[c*BANK_ID_W+:BANK_ID_W] == b[BANK_ID_W-1:0];
      end
      srsp_pick = srsp_rr[b*CORE_W+:CORE_W];
      for (o = NCORE - 1; o >= 0; o = o - 1) begin
        srsp_idx = srsp_rr[b*CORE_W+:CORE_W] + o[CORE_W-1:0];
        if (srsp_candidate[srsp_idx]) begin
          srsp_pick = srsp_idx;
        end
      end

      if (srsp_go[b] && srsp_more[b]) begin
        srsp_go_next[b] = 1'b1;
      end else if (srsp_candidate != {NCORE{1'b0}}) begin
        srsp_start_bank[b] = 1'b1;
        srsp_go_next[b] = 1'b1;
        srsp_more_next[b] = !adp_srsp_last[srsp_pick];
        srsp_core_next[b*CORE_W+:CORE_W] = srsp_pick;
        srsp_sent[b*NCORE+:NCORE] = {{(NCORE - 1) {1'b0}}, 1'b1} << srsp_pick;
      end
      if (srsp_go_next[b]) begin
        srsp_take_next[srsp_core_next[b*CORE_W+:CORE_W]] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin : srsp_state
    integer b;

    if (!rst_n) begin
      srsp_go         <= {BANKS{1'b0}};
      srsp_more       <= {BANKS{1'b0}};
      srsp_core_q     <= {(BANKS * CORE_W) {1'b0}};
      srsp_rr         <= {(BANKS * CORE_W) {1'b0}};
      srsp_pending    <= {(BANKS * NCORE) {1'b0}};
      srsp_pending_q  <= {(BANKS * NCORE) {1'b0}};
      xbar_srsp_take  <= {NCORE{1'b0}};
      xbar_srsp_valid <= {BANKS{1'b0}};
    end else begin
      srsp_go         <= srsp_go_next;
      srsp_more       <= srsp_more_next;
      srsp_core_q     <= srsp_core_next;
      srsp_pending    <= srsp_sent;
      srsp_pending_q  <= srsp_pending;
      xbar_srsp_take  <= srsp_take_next;
      xbar_srsp_valid <= srsp_go;
      for (b = 0; b < BANKS; b = b + 1) begin
        if (srsp_start_bank[b]) begin
          srsp_rr[b*CORE_W+:CORE_W] <= srsp_core_next[b*CORE_W+:CORE_W] + 1'b1;
        end
      end
    end
  end

  // SNOOP RESPONSE OUTPUT REGISTERS
  always @(*) begin : srsp_mux
    integer b;

    for (b = 0; b < BANKS; b = b + 1) begin
      sel_core                        = srsp_core_q[b*CORE_W+:CORE_W];
      srsp_mux_opcode[b*SOP_W+:SOP_W] = adp_srsp_opcode[sel_core*SOP_W+:SOP_W];
      srsp_mux_addr[b*LA_W+:LA_W]     = adp_srsp_addr[sel_core*LA_W+:LA_W];
      srsp_mux_stag[b*STAG_W+:STAG_W] = adp_srsp_stag[sel_core*STAG_W+:STAG_W];
      srsp_mux_txn[b*TXN_W+:TXN_W]    = adp_srsp_txn[sel_core*TXN_W+:TXN_W];
      srsp_mux_last[b]                = adp_srsp_last[sel_core];
      srsp_mux_data[b*BEAT_W+:BEAT_W] = adp_srsp_data[sel_core*BEAT_W+:BEAT_W];
    end
  end

  always @(posedge clk) begin : srsp_out
    integer b;

    for (b = 0; b < BANKS; b = b + 1) begin
      if (srsp_go[b]) begin
        xbar_srsp_core[b*CORE_W+:CORE_W] <= srsp_core_q[b*CORE_W+:CORE_W];
        xbar_srsp_opcode[b*SOP_W+:SOP_W] <= srsp_mux_opcode[b*SOP_W+:SOP_W];
        xbar_srsp_addr[b*LA_W+:LA_W]     <= srsp_mux_addr[b*LA_W+:LA_W];
        xbar_srsp_stag[b*STAG_W+:STAG_W] <= srsp_mux_stag[b*STAG_W+:STAG_W];
        xbar_srsp_txn[b*TXN_W+:TXN_W]    <= srsp_mux_txn[b*TXN_W+:TXN_W];
        xbar_srsp_last[b]                <= srsp_mux_last[b];
        xbar_srsp_data[b*BEAT_W+:BEAT_W] <= srsp_mux_data[b*BEAT_W+:BEAT_W];
      end
    end
  end

endmodule
