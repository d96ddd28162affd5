// Prefetch issue toward one bank: core pick, recent-issue filter and request queue.
module cl2_pf_issue #(
    parameter integer NCORE = 8
) (
    clk,
    rst_n,
    ctl_init_done,
    ctl_pf_threshold,
    bank_mshr_used,
    gen_valid,
    gen_line,
    iss_take,
    pf_req_valid,
    pf_req_opcode,
    pf_req_addr,
    pf_req_core,
    xbar_pf_grant,
    iss_queued,
    iss_count
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, each unit uses a few
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LA_W = CL2_LA_W;
  localparam integer CORE_W = CL2_CORE_W;
  localparam integer USED_W = CL2_MSHR_W + 1;
  localparam integer QUEUE = 2;
  localparam integer QUEUE_CNT_W = 2;
  localparam [QUEUE_CNT_W:0] QUEUE_ROOM = QUEUE[QUEUE_CNT_W:0];
  localparam [CL2_PF_STALL_W-1:0] STALL_MAX = CL2_PF_STALL[CL2_PF_STALL_W-1:0];
  localparam integer FILTER = 8;
  localparam integer FILTER_W = 3;
  localparam integer ENTRY_W = CORE_W + LA_W;

  input wire clk;
  input wire rst_n;
  input wire ctl_init_done;
  input wire [USED_W-1:0] ctl_pf_threshold;
  input wire [USED_W-1:0] bank_mshr_used;

  // LINES OF THE CORES FOR THIS BANK
  input wire [NCORE-1:0] gen_valid;
  input wire [NCORE*LA_W-1:0] gen_line;
  output reg [NCORE-1:0] iss_take;

  // REQUEST HEAD
  output wire pf_req_valid;
  output wire [CL2_BOP_W-1:0] pf_req_opcode;
  output wire [CL2_PA_W-1:0] pf_req_addr;
  output wire [CORE_W-1:0] pf_req_core;
  input wire xbar_pf_grant;

  // STATUS FOR THE CHECKER
  output wire iss_queued;
  output wire [QUEUE_CNT_W-1:0] iss_count;

  reg [CORE_W-1:0] rr_core;
  reg [CORE_W-1:0] pick;
  reg [CORE_W-1:0] idx;
  wire pick_any;
  wire pick_room;
  wire stall_full;
  reg [CL2_PF_STALL_W-1:0] stall_q;  // cycles offered without room

  reg pick_valid_i1;
  reg [LA_W-1:0] pick_line_i1;
  reg [CORE_W-1:0] pick_core_i1;

  reg [FILTER-1:0] filt_valid;
  reg [FILTER*LA_W-1:0] filt_line;
  reg [FILTER_W-1:0] filt_ptr;
  reg filt_hit_i1;
  wire push_i1;

  wire queue_ready;
  wire [ENTRY_W-1:0] head;
  reg room;  // MSHR count below the threshold in the cycle before


  // CORE PICK
  // Round-robin from the core after the last one picked. A line is picked
  // while the queue has room for it and for the line picked the cycle
  // before, so a short burst to one bank waits in the generators. After
  // CL2_PF_STALL cycles without room the bank picks anyway and drops the
  // lines, so a bank whose prefetches are never granted does not hold up the
  // cores' lines for the other banks.
  assign pick_room  = ({1'b0, iss_count} + {{QUEUE_CNT_W{1'b0}}, pick_valid_i1}) < QUEUE_ROOM;
  assign pick_any   = (pick_room || stall_full) && gen_valid != {NCORE{1'b0}};
  assign stall_full = stall_q == STALL_MAX;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= {CL2_PF_STALL_W{1'b0}};
    end else if (gen_valid == {NCORE{1'b0}} || pick_room) begin
      stall_q <= {CL2_PF_STALL_W{1'b0}};
    end else if (!stall_full) begin
      stall_q <= stall_q + 1'b1;
    end
  end

  always @(*) begin : core_pick
    integer o;

    pick = rr_core;
    idx  = rr_core;
    for (o = NCORE - 1; o >= 0; o = o - 1) begin
      idx = rr_core + o[CORE_W-1:0];
      if (gen_valid[idx]) begin
        pick = idx;
      end
    end
    iss_take = {NCORE{1'b0}};
    if (pick_any) begin
      iss_take[pick] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_core       <= {CORE_W{1'b0}};
      pick_valid_i1 <= 1'b0;
    end else begin
      if (pick_any) begin
        rr_core <= pick + 1'b1;
      end
      pick_valid_i1 <= pick_any;
    end
  end

  always @(posedge clk) begin
    pick_line_i1 <= gen_line[pick*LA_W+:LA_W];
    pick_core_i1 <= pick;
  end

  // I1 RECENT-ISSUE FILTER
  // The filter holds the last eight lines queued for this bank, oldest
  // overwritten first. A line found there, or one picked after a stall that
  // finds the queue full, is dropped.
  always @(*) begin : filter_compare
    integer f;

    filt_hit_i1 = 1'b0;
    for (f = 0; f < FILTER; f = f + 1) begin
      if (filt_valid[f] && filt_line[f*LA_W+:LA_W] == pick_line_i1) begin
        filt_hit_i1 = 1'b1;
      end
    end
  end

  assign push_i1 = pick_valid_i1 && !filt_hit_i1 && queue_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filt_valid <= {FILTER{1'b0}};
      filt_ptr   <= {FILTER_W{1'b0}};
    end else if (push_i1) begin
      filt_valid[filt_ptr] <= 1'b1;
      filt_ptr             <= filt_ptr + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (push_i1) begin
      filt_line[filt_ptr*LA_W+:LA_W] <= pick_line_i1;
    end
  end

  // REQUEST QUEUE
  cl2_fifo #(
      .DEPTH(QUEUE),
      .WIDTH(ENTRY_W)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pick_valid_i1 && !filt_hit_i1),
      .in_ready (queue_ready),
      .in_data  ({pick_core_i1, pick_line_i1}),
      .out_valid(iss_queued),
      .out_ready(xbar_pf_grant),
      .out_data (head),
      .count    (iss_count)
  );

  // HEAD TO THE CROSSBAR
  // The MSHR count is compared a cycle ahead, so the head goes to the
  // crossbar from flops. The throttle only hides the head. A grant from the
  // cycle before can arrive while it is hidden, and it still takes the head.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room <= 1'b0;
    end else begin
      room <= bank_mshr_used < ctl_pf_threshold;
    end
  end

  assign pf_req_valid  = iss_queued && ctl_init_done && room;
  assign pf_req_opcode = CL2_BOP_PREFETCH;
  assign pf_req_addr   = {head[LA_W-1:0], {CL2_OFFSET_W{1'b0}}};
  assign pf_req_core   = head[LA_W+:CORE_W];

endmodule
