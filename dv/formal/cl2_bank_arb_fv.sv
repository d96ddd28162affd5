module cl2_bank_arb_fv #(
    parameter integer GAP_MAX = 45
) (
    input wire clk,

    input wire       init_done,
    input wire       grant_valid,
    input wire [3:0] grant_src,
    input wire       grant_mrg,    // the request may end in the merge path (an AMO)
    input wire       fix_push      // a grant's first beat is uncorrectable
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
  // Only the ports that the crossbar, the pipeline and the repair queue tie
  // together are connected. Every other input is left open, and the script
  // turns it into a free input in every cycle: MSHR work, installs, SRSP
  // messages, response and WbAck slots returned, forwarded fills, free MSHRs
  // and tracker entries, and the maintenance offer.
  wire       bank_req_open;
  wire [9:0] bank_src_ok;
  wire       xbar_req_valid;
  wire [3:0] xbar_req_src;
  wire       xbar_req_mrg;
  wire       arb_pick_valid;
  wire       arb_pick_replay;
  wire       arb_pick_send;
  wire       pipe_p0_drop = arb_pick_valid && xbar_req_valid;
  wire       fix_valid;
  wire       arb_fix_take;
  wire       fix_full;

  cl2_bank_arb #(
      .BANKS(1),
      .SETS (2)
  ) u_bank_arb (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_q),
      .bank_req_open (bank_req_open),
      .bank_src_ok   (bank_src_ok),
      .xbar_req_valid(xbar_req_valid),
      .xbar_req_src  (xbar_req_src),
      .xbar_req_mrg  (xbar_req_mrg),
      .pipe_p0_drop  (pipe_p0_drop),
      .fix_valid     (fix_valid),
      .arb_fix_take  (arb_fix_take),
      .arb_pick_valid(arb_pick_valid),
      .arb_pick_replay(arb_pick_replay),
      .arb_pick_send (arb_pick_send)
  );

  // REPAIR QUEUE
  // Any request, replay or send may come back uncorrectable. Its first
  // beat, and with it the push, comes 7 or 8 cycles after it entered P0,
  // and first beats are at least two cycles apart on the one data port.
  // A maintenance operation answers no core and never pushes.
  wire       read_p0 = xbar_req_valid ||
      (arb_pick_valid && (arb_pick_replay || arb_pick_send) && !pipe_p0_drop);
  reg  [8:1] read_hist_q;
  reg        push_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_hist_q <= 8'd0;
      push_q      <= 1'b0;
    end else begin
      read_hist_q <= {read_hist_q[7:1], read_p0};
      push_q      <= fix_push;
    end
  end

  always @(*) begin
    if (fix_push) begin
      assume ((read_hist_q[7] || read_hist_q[8]) && !push_q);
    end
  end

  // The request-slot bound is proved without uncorrectable grants, and the
  // queue's room with them (CL2_FV_ERRORS).
`ifndef CL2_FV_ERRORS
  always @(*) begin
    assume (!fix_push);
  end
`endif

  cl2_bank_fix #(
      .BANKS(1),
      .SETS (2)
  ) u_bank_fix (
      .clk         (clk),
      .rst_n       (rst_n),
      .rsp_fix_v   (fix_push),
      .arb_fix_take(arb_fix_take),
      .fix_valid   (fix_valid),
      .fix_full    (fix_full)
  );

`ifdef CL2_FV_ERRORS
  always @(posedge clk) begin
    if (rst_n) begin
      fix_room : assert (!(fix_push && fix_full && !arb_fix_take));
      fix_packed : assert (!(u_bank_fix.valid_q[3] && !u_bank_fix.valid_q[2]) &&
          !(u_bank_fix.valid_q[2] && !u_bank_fix.valid_q[1]) &&
          !(u_bank_fix.valid_q[1] && !u_bank_fix.valid_q[0]));
    end
  end
`endif

  // CROSSBAR
  // A grant enters P0 in the cycle after an open request slot, for a source
  // that was eligible in that slot. Which source, and whether it is granted
  // at all, is free.
  reg       open_q;
  reg [9:0] src_ok_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_q   <= 1'b0;
      src_ok_q <= 10'd0;
    end else begin
      open_q   <= bank_req_open;
      src_ok_q <= bank_src_ok;
    end
  end

  assign xbar_req_valid = grant_valid && open_q && (grant_src < 4'd10) && src_ok_q[grant_src];
  assign xbar_req_src   = grant_src;
  assign xbar_req_mrg   = grant_mrg;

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

`ifndef CL2_FV_ERRORS
  always @(posedge clk) begin
    if (rst_n) begin
      arb_open_gap : assert (gap_q <= GAP_MAX);
    end
  end
`endif

`ifdef CL2_FV_REACH
  always @(posedge clk) begin
    if (rst_n) begin
      reach_gap_long : assert (gap_q < GAP_MAX - 1);
    end
  end
`endif

endmodule
