module cl2_bank_arb_fv #(
    parameter integer GAP_MAX  = 45,
    parameter integer PASS_MAX = 2,
    parameter integer WAIT_MAX = 138
) (
    input wire clk,

    // REQUEST HEADS, CORES 0 AND 1
    input wire [1:0] head_valid,
    input wire       head_older,  // core 0's head is older than core 1's
    input wire [1:0] head_mrg,    // the head may end in the merge path (an AMO)
    input wire       track_go,

    // REST OF THE BANK
    input wire         init_done,
    input wire [  9:0] rsp_free,
    input wire         mshr_free_ok,
    input wire         trk_free_ok,
    input wire [ 31:0] mshr_want_replay,
    input wire [ 31:0] mshr_want_send,
    input wire [ 31:0] mshr_want_install,
    input wire [ 31:0] mshr_lbsel,
    input wire         merge_lbb,
    input wire [  4:0] merge_mshr,
    input wire [ 31:0] mshr_mrg,
    input wire [ 31:0] mshr_mnt,
    input wire         mnt_req_valid,
    input wire         fix_valid,
    input wire [  7:0] wb_want,
    input wire [  7:0] wb_need_ack,
    input wire         release_slot,
    input wire [  3:0] release_dest,
    input wire [127:0] mshr_src_flat,
    input wire         fwd_resv,
    input wire         fwd_cancel,
    input wire [  3:0] fwd_dest,
    input wire [  3:0] fwd_query_dest
);

  // RESET
  // Reset is asserted in the first cycle only.
  reg  started = 1'b0;
  wire rst_n = started;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // Tag initialization ends once and stays done.
  reg init_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_q <= 1'b0;
    end else begin
      init_q <= init_q || init_done;
    end
  end

  // BANK ARBITER
  wire        bank_req_open;
  wire [ 9:0] bank_src_ok;
  wire        xbar_req_valid;
  wire [ 3:0] xbar_req_src;
  wire        xbar_req_mrg;
  wire        arb_pick_valid;
  wire        pipe_p0_drop = arb_pick_valid && xbar_req_valid;
  wire        arb_fix_take;
  wire [31:0] arb_fwd_ok_vec;
  wire [31:0] arb_fwd_own_vec;
  wire [31:0] arb_fwd_other_vec;
  wire        arb_next_mshr_v;
  wire [ 4:0] arb_next_mshr;
  wire        arb_next_slot_v;
  wire [ 2:0] arb_next_slot;
  wire        arb_pick_replay;
  wire        arb_pick_send;
  wire        arb_pick_install;
  wire        arb_pick_srsp;
  wire [ 4:0] arb_pick_mshr;
  wire [ 2:0] arb_pick_slot;
  wire        arb_pick_mnt;
  wire        arb_pick_fix;
  wire [29:0] arb_rsp_avail_flat;

  cl2_bank_arb #(
      .BANKS(1),
      .SETS (2)
  ) u_bank_arb (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_done           (init_q),
      .bank_req_open       (bank_req_open),
      .bank_src_ok         (bank_src_ok),
      .xbar_req_valid      (xbar_req_valid),
      .xbar_req_src        (xbar_req_src),
      .xbar_req_mrg        (xbar_req_mrg),
      .xbar_rsp_free       (rsp_free),
      .mshr_free_ok        (mshr_free_ok),
      .trk_free_ok         (trk_free_ok),
      .mshr_want_replay    (mshr_want_replay),
      .mshr_want_send      (mshr_want_send),
      .mshr_want_install   (mshr_want_install),
      .mshr_lbsel          (mshr_lbsel),
      .pipe_p4_merge_lbb   (merge_lbb),
      .pipe_p4_merge_mshr  (merge_mshr),
      .mshr_mrg            (mshr_mrg),
      .mshr_mnt            (mshr_mnt),
      .mnt_req_valid       (mnt_req_valid),
      .fix_valid           (fix_valid),
      .arb_fix_take        (arb_fix_take),
      .wb_want             (wb_want),
      .wb_need_ack         (wb_need_ack),
      .pipe_p4_release_slot(release_slot),
      .pipe_p4_release_dest(release_dest),
      .mshr_src_flat       (mshr_src_flat),
      .mshr_fwd_resv       (fwd_resv),
      .mshr_fwd_cancel     (fwd_cancel),
      .mshr_fwd_dest       (fwd_dest),
      .mshr_fwd_query_dest (fwd_query_dest),
      .arb_fwd_ok_vec      (arb_fwd_ok_vec),
      .arb_fwd_own_vec     (arb_fwd_own_vec),
      .arb_fwd_other_vec   (arb_fwd_other_vec),
      .pipe_p0_drop        (pipe_p0_drop),
      .arb_next_mshr_v     (arb_next_mshr_v),
      .arb_next_mshr       (arb_next_mshr),
      .arb_next_slot_v     (arb_next_slot_v),
      .arb_next_slot       (arb_next_slot),
      .arb_pick_valid      (arb_pick_valid),
      .arb_pick_replay     (arb_pick_replay),
      .arb_pick_send       (arb_pick_send),
      .arb_pick_install    (arb_pick_install),
      .arb_pick_srsp       (arb_pick_srsp),
      .arb_pick_mshr       (arb_pick_mshr),
      .arb_pick_slot       (arb_pick_slot),
      .arb_pick_mnt        (arb_pick_mnt),
      .arb_pick_fix        (arb_pick_fix),
      .arb_rsp_avail_flat  (arb_rsp_avail_flat)
  );

  // REQUEST HEADS
  // As in the bank harness, a head stays in view until its grant and the
  // next head can appear one cycle after P0.
  reg [1:0] head_v_q;
  reg [1:0] head_new_q;
  reg [1:0] head_mrg_q;
  wire [9:0] arb_grant;
  wire [1:0] head_load = arb_grant[1:0] | ~head_v_q;
  integer c;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_v_q   <= 2'd0;
      head_new_q <= 2'd0;
    end else begin
      for (c = 0; c < 2; c = c + 1) begin
        head_new_q[c] <= head_load[c] && head_valid[c];
        if (head_load[c]) begin
          head_v_q[c]   <= head_valid[c];
          head_mrg_q[c] <= head_mrg[c];
        end
      end
    end
  end

  wire [99:0] src_older = {89'd0, !head_older, 8'd0, head_older, 1'b0};

  cl2_req_arb #(
      .NSRC(10),
      .FILL(1)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid({8'd0, head_v_q}),
      .src_ok   (bank_src_ok),
      .req_open (bank_req_open),
      .src_older(src_older),
      .grant    (arb_grant)
  );

  assign xbar_req_valid = arb_grant[0] || arb_grant[1];
  assign xbar_req_src   = {3'd0, arb_grant[1]};
  assign xbar_req_mrg   = head_mrg_q[arb_grant[1]];

  // REQUEST SLOTS
  // While some source is eligible a request slot opens at least once in
  // every GAP_MAX + 1 cycles.
  reg [6:0] gap_q;

  always @(posedge clk) begin
    if (!rst_n || bank_req_open || (bank_src_ok == 10'd0)) begin
      gap_q <= 7'd0;
    end else if (gap_q != 7'h7f) begin
      gap_q <= gap_q + 7'd1;
    end
  end

  // WAIT FOR THE GRANT
  // One head of the chosen core is followed from the cycle it comes into
  // view for as long as its core stays eligible. It sees at most PASS_MAX
  // grants to the other core and reaches P0 at most WAIT_MAX cycles after
  // it came into view.
  reg        track_core_q;  // free start value, never changes
  reg        track_q;
  reg  [7:0] age_q;
  reg  [2:0] pass_q;
  reg  [2:0] opens_q;  // request slots since the head came into view

  wire       track_ok = bank_src_ok[track_core_q];
  wire       track_grant = arb_grant[track_core_q];
  wire       track_start = !track_q && track_go && head_new_q[track_core_q] && track_ok;

  always @(posedge clk) begin
    track_core_q <= track_core_q;
    if (!rst_n) begin
      track_q <= 1'b0;
    end else if (track_start) begin
      track_q <= 1'b1;
      age_q   <= 8'd1;
      pass_q  <= 3'd0;
      opens_q <= {2'd0, bank_req_open};
    end else if (track_q) begin
      if (bank_req_open && (opens_q != 3'd7)) begin
        opens_q <= opens_q + 3'd1;
      end
      if (age_q != 8'hff) begin
        age_q <= age_q + 8'd1;
      end
      if (arb_grant[!track_core_q] && (pass_q != 3'd7)) begin
        pass_q <= pass_q + 3'd1;
      end
      if (track_grant || !track_ok) begin
        track_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      arb_open_gap : assert (gap_q <= GAP_MAX);
      if (track_q) begin
        arb_passed : assert (pass_q <= PASS_MAX);
        arb_wait : assert (age_q <= WAIT_MAX);
        // helper invariants: every cycle of the wait is a request slot or
        // part of a closed run, and the head is granted in the slot after
        // its last pass
        arb_opens : assert (opens_q <= PASS_MAX + 1);
        arb_age_split : assert (age_q <= opens_q * (GAP_MAX + 1) + gap_q);
      end
    end
  end

`ifdef CL2_FV_REACH
  always @(posedge clk) begin
    if (rst_n) begin
      reach_gap_long : assert (gap_q < GAP_MAX - 1);
    end
  end
`endif

endmodule
