// Bound checker for the writeback slots and their line RAMs.
module cl2_wbslot_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] pick_v_q,
    input logic [2:0] slot_p2_q,
    input logic [2:0] pipe_p3_slot,
    input logic [2:0] pipe_p4_slot,
    input logic       pipe_p4_srsp_done,
    input logic       pipe_p4_srsp_retry,
    input logic [7:0] inpipe_q,
    input logic [7:0] head_q,
    input logic [7:0] tail_q,
    input logic [15:0] full_q,
    input logic [15:0] busy_q,
    input logic       xbar_srsp_valid,
    input logic [2:0] xbar_srsp_core
);

  // SLOT TRACKING
  // The line RAMs are read from the slot of P2 tracked here, which must be
  // the source the pipeline carries at P3.
  a_slot_tracked :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_v_q[1] |=> pipe_p3_slot == $past(slot_p2_q));
  a_slot_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pipe_p4_srsp_done || pipe_p4_srsp_retry) |->
      $past(pick_v_q[1], 2) && $past(slot_p2_q, 2) == pipe_p4_slot);

  // A slot in the pipeline takes no beats, so its line is stable while read.
  a_no_beat_in_pipe :
  assert property (@(posedge clk) disable iff (!rst_n)
      xbar_srsp_valid |-> !(inpipe_q[xbar_srsp_core] &&
      tail_q[xbar_srsp_core] == head_q[xbar_srsp_core]));

  // The head payload moves to the other slot's at P4, so no beat may land in
  // the head slot that leaves.
  a_no_beat_leaving_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pipe_p4_srsp_done && xbar_srsp_valid && xbar_srsp_core == pipe_p4_slot) |->
      tail_q[pipe_p4_slot] != head_q[pipe_p4_slot]);

  // A beat never lands in a slot holding a whole message.
  a_beat_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      xbar_srsp_valid |-> !full_q[{xbar_srsp_core, tail_q[xbar_srsp_core]}]);

  // Only a core's head slot is offered or in the pipeline.
  a_inpipe_head_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (inpipe_q & ~{busy_q[15], busy_q[13], busy_q[11], busy_q[9], busy_q[7], busy_q[5],
      busy_q[3], busy_q[1]} & head_q) == 8'd0 &&
      (inpipe_q & ~{busy_q[14], busy_q[12], busy_q[10], busy_q[8], busy_q[6], busy_q[4],
      busy_q[2], busy_q[0]} & ~head_q) == 8'd0);

endmodule

bind cl2_wbslot cl2_wbslot_chk u_cl2_wbslot_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .pick_v_q       (pick_v_q),
    .slot_p2_q      (slot_p2_q),
    .pipe_p3_slot   (pipe_p3_slot),
    .pipe_p4_slot   (pipe_p4_slot),
    .pipe_p4_srsp_done(pipe_p4_srsp_done),
    .pipe_p4_srsp_retry(pipe_p4_srsp_retry),
    .inpipe_q       (inpipe_q),
    .head_q         (head_q),
    .tail_q         (tail_q),
    .full_q         (full_q),
    .busy_q         (busy_q),
    .xbar_srsp_valid(xbar_srsp_valid),
    .xbar_srsp_core (xbar_srsp_core)
);
