// Simulation twin of the worst-hit bound, from a head in view to its first beat.
module cl2_hit_wait_chk #(
    parameter int NSRC     = 10,
    parameter int FILL     = 1,
    parameter int GAP_MAX  = 34,
    parameter int BEAT_MAX = 8,
    parameter int PENDING  = 8
) (
    input logic            clk,
    input logic            rst_n,
    input logic [NSRC-1:0] req_valid,       // heads in view at the bank's request arbiter
    input logic [NSRC-1:0] src_ok,
    input logic            xbar_req_valid,
    input logic [     3:0] xbar_req_src,
    input logic [     5:0] xbar_req_txn,
    input logic            hit_p4,          // the new request at P4 is granted from the data array
    input logic            bank_rspd_valid,
    input logic [     3:0] bank_rspd_dest,
    input logic [     2:0] bank_rspd_opcode,
    input logic [     5:0] bank_rspd_txn,
    input logic            bank_rspd_last
);

  `include "cl2_defs.vh"

  localparam int NROT = NSRC - FILL;
  localparam int WAIT_MAX = (2 * (NROT - 1) + 1) * (GAP_MAX + 1);
  localparam int HIT_MAX = WAIT_MAX + BEAT_MAX;
  localparam int OTHERS_MAX = 2 * (NROT - 1);  // grants to other sources while a head waits

  longint cycle_q;
  logic [NSRC-1:0] grant;
  logic [NSRC-1:0] valid_q;
  logic [NSRC-1:0] grant_q;
  logic [NROT-1:0] follow_q;
  longint start_q[NROT];
  int others_q[NROT];
  int others_worst_q;

  // P0 TO P4
  logic [3:0] p_follow_q;
  longint p_start_q[4];
  logic [3:0] p_src_q[4];
  logic [5:0] p_txn_q[4];

  // HITS WAITING FOR THE FIRST BEAT
  logic [PENDING-1:0] pend_v_q;
  longint pend_start_q[PENDING];
  logic [3:0] pend_src_q[PENDING];
  logic [5:0] pend_txn_q[PENDING];

  logic first_beat;
  logic [PENDING-1:0] pend_done;
  logic [PENDING-1:0] pend_free;
  logic [PENDING-1:0] pend_alloc;
  logic alloc_full;

  longint hits_seen;
  longint worst_seen;

  always_comb begin
    for (int s = 0; s < NSRC; s++) begin
      grant[s] = xbar_req_valid && (xbar_req_src == s[3:0]);
    end
  end

  assign first_beat = bank_rspd_valid && !bank_rspd_last &&
      ((bank_rspd_opcode == CL2_RSP_DATA_SHARED) || (bank_rspd_opcode == CL2_RSP_DATA_UNIQUE) ||
       (bank_rspd_opcode == CL2_RSP_IO_DATA));

  // Only the oldest matching entry takes a beat, in case a transaction ID
  // comes back before its earlier hit has been answered.
  always_comb begin
    logic matched;
    matched = 1'b0;
    for (int i = 0; i < PENDING; i++) begin
      pend_done[i] = 1'b0;
    end
    for (int i = 0; i < PENDING; i++) begin
      if (first_beat && pend_v_q[i] && !matched && (pend_src_q[i] == bank_rspd_dest) &&
          (pend_txn_q[i] == bank_rspd_txn)) begin
        logic older_left;
        older_left = 1'b0;
        for (int j = 0; j < PENDING; j++) begin
          if (j != i && pend_v_q[j] && (pend_src_q[j] == bank_rspd_dest) &&
              (pend_txn_q[j] == bank_rspd_txn) && (pend_start_q[j] < pend_start_q[i])) begin
            older_left = 1'b1;
          end
        end
        if (!older_left) begin
          pend_done[i] = 1'b1;
          matched = 1'b1;
        end
      end
    end
    pend_free = ~pend_v_q | pend_done;
    pend_alloc = '0;
    alloc_full = 1'b1;
    if (p_follow_q[3] && hit_p4) begin
      for (int i = 0; i < PENDING; i++) begin
        if (alloc_full && pend_free[i]) begin
          pend_alloc[i] = 1'b1;
          alloc_full = 1'b0;
        end
      end
    end else begin
      alloc_full = 1'b0;
    end
  end

  // FOLLOWED HEADS
  // A head is followed from the cycle it comes into view while its source
  // is eligible. It is dropped if the source loses eligibility before the
  // grant, or at P4 if it is not granted from the data array.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q    <= 0;
      valid_q    <= '0;
      grant_q    <= '0;
      follow_q   <= '0;
      p_follow_q <= '0;
      pend_v_q   <= '0;
      hits_seen  <= 0;
      worst_seen <= 0;
      others_worst_q <= 0;
      for (int s = 0; s < NROT; s++) others_q[s] <= 0;
    end else begin
      cycle_q <= cycle_q + 1;
      valid_q <= req_valid;
      grant_q <= grant;

      for (int s = 0; s < NROT; s++) begin
        if (follow_q[s]) begin
          if (grant[s] || !src_ok[s] || !req_valid[s]) follow_q[s] <= 1'b0;
          if (xbar_req_valid && (xbar_req_src != s[3:0])) begin
            others_q[s] <= others_q[s] + 1;
            if (others_q[s] + 1 > others_worst_q) others_worst_q <= others_q[s] + 1;
          end
        end else if (req_valid[s] && (!valid_q[s] || grant_q[s]) && src_ok[s]) begin
          follow_q[s] <= 1'b1;
          start_q[s]  <= cycle_q;
          others_q[s] <= 0;
        end
      end

      p_follow_q <= {p_follow_q[2:0], 1'b0};
      for (int k = 1; k < 4; k++) begin
        p_start_q[k] <= p_start_q[k-1];
        p_src_q[k]   <= p_src_q[k-1];
        p_txn_q[k]   <= p_txn_q[k-1];
      end
      p_src_q[0] <= xbar_req_src;
      p_txn_q[0] <= xbar_req_txn;
      if (xbar_req_valid && (xbar_req_src < NROT) && follow_q[xbar_req_src]) begin
        p_follow_q[0] <= 1'b1;
        p_start_q[0]  <= start_q[xbar_req_src];
      end

      for (int i = 0; i < PENDING; i++) begin
        if (pend_done[i]) begin
          pend_v_q[i] <= 1'b0;
          hits_seen <= hits_seen + 1;
          if (cycle_q - pend_start_q[i] > worst_seen) worst_seen <= cycle_q - pend_start_q[i];
        end
        if (pend_alloc[i]) begin
          pend_v_q[i]     <= 1'b1;
          pend_start_q[i] <= p_start_q[3];
          pend_src_q[i]   <= p_src_q[3];
          pend_txn_q[i]   <= p_txn_q[3];
        end
      end
    end
  end

  // HIT BOUND
  // A followed head is granted within WAIT_MAX cycles, and if P4 grants it
  // from the data array its first beat leaves within HIT_MAX cycles of the
  // cycle it came into view.
  for (genvar gs = 0; gs < NROT; gs++) begin : g_src
    a_hit_wait_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        follow_q[gs] |-> (cycle_q - start_q[gs] <= WAIT_MAX));
    a_hit_wait_others :
    assert property (@(posedge clk) disable iff (!rst_n) others_q[gs] <= OTHERS_MAX);
  end

  for (genvar gi = 0; gi < PENDING; gi++) begin : g_pend
    a_hit_wait_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
        pend_v_q[gi] |-> (cycle_q - pend_start_q[gi] <= HIT_MAX));
  end

  a_hit_wait_room :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_full);

  // The test runner reads the last line of the log, so the summary is
  // printed only on request (+hit_wait_report).
  final begin
    if ($test$plusargs("hit_wait_report")) begin
      $display("cl2_hit_wait_chk %m: %0d followed hits, longest %0d cycles from view to first beat, bound %0d",
               hits_seen, worst_seen, HIT_MAX);
      $display("cl2_hit_wait_chk %m: at most %0d grants to other sources while a head waited, bound %0d",
               others_worst_q, OTHERS_MAX);
    end
  end

endmodule

// One twin per bank, bound into the top level. The P4 decision is read from
// each bank's pipeline.
module cl2_hit_wait_top_chk #(
    parameter int BANKS = 4,
    parameter int N     = 8,
    parameter int NSRC  = 10
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [N*BANKS-1:0]   adp_req_valid,
    input logic [  BANKS-1:0]   iop_req_valid,
    input logic [  BANKS-1:0]   pf_req_valid,
    input logic [BANKS*NSRC-1:0] bank_src_ok,
    input logic [  BANKS-1:0]   xbar_req_valid,
    input logic [BANKS*4-1:0]   xbar_req_src,
    input logic [BANKS*6-1:0]   xbar_req_txn,
    input logic [  BANKS-1:0]   bank_rspd_valid,
    input logic [BANKS*4-1:0]   bank_rspd_dest,
    input logic [BANKS*3-1:0]   bank_rspd_opcode,
    input logic [BANKS*6-1:0]   bank_rspd_txn,
    input logic [  BANKS-1:0]   bank_rspd_last
);

  for (genvar gb = 0; gb < BANKS; gb++) begin : g_twin
    logic [NSRC-1:0] heads;

    for (genvar gc = 0; gc < N; gc++) begin : g_core
      assign heads[gc] = adp_req_valid[gc*BANKS+gb];
    end
    assign heads[N]   = iop_req_valid[gb];
    assign heads[N+1] = pf_req_valid[gb];

    cl2_hit_wait_chk #(
        .NSRC(NSRC)
    ) u_twin (
        .clk             (clk),
        .rst_n           (rst_n),
        .req_valid       (heads),
        .src_ok          (bank_src_ok[gb*NSRC+:NSRC]),
        .xbar_req_valid  (xbar_req_valid[gb]),
        .xbar_req_src    (xbar_req_src[gb*4+:4]),
        .xbar_req_txn    (xbar_req_txn[gb*6+:6]),
        .hit_p4          (g_bank[gb].u_bank.u_pipe.dec_data && g_bank[gb].u_bank.u_pipe.new_p4),
        .bank_rspd_valid (bank_rspd_valid[gb]),
        .bank_rspd_dest  (bank_rspd_dest[gb*4+:4]),
        .bank_rspd_opcode(bank_rspd_opcode[gb*3+:3]),
        .bank_rspd_txn   (bank_rspd_txn[gb*6+:6]),
        .bank_rspd_last  (bank_rspd_last[gb])
    );
  end

endmodule

bind cl2_top cl2_hit_wait_top_chk #(
    .BANKS(BANKS),
    .N    (N),
    .NSRC (NSRC)
) u_cl2_hit_wait_top_chk (
    .clk             (clk),
    .rst_n           (sys_rst_n),
    .adp_req_valid   (adp_req_valid),
    .iop_req_valid   (iop_req_valid),
    .pf_req_valid    (pf_req_valid),
    .bank_src_ok     (bank_src_ok),
    .xbar_req_valid  (xbar_req_valid),
    .xbar_req_src    (xbar_req_src),
    .xbar_req_txn    (xbar_req_txn),
    .bank_rspd_valid (bank_rspd_valid),
    .bank_rspd_dest  (bank_rspd_dest),
    .bank_rspd_opcode(bank_rspd_opcode),
    .bank_rspd_txn   (bank_rspd_txn),
    .bank_rspd_last  (bank_rspd_last)
);
