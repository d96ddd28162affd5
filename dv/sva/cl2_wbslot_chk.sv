// Bound checker for the writeback slots and their line RAMs.
module cl2_wbslot_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] pick_v_q,
    input logic [2:0] slot_p2_q,
    input logic [2:0] pipe_p3_slot,
    input logic [7:0] inpipe_q,
    input logic       xbar_srsp_valid,
    input logic [2:0] xbar_srsp_core
);

  // SLOT TRACKING
  // The line RAMs are read from the slot of P2 tracked here, which must be
  // the source the pipeline carries at P3.
  a_slot_tracked :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_v_q[1] |=> pipe_p3_slot == $past(slot_p2_q));

  // A slot in the pipeline takes no beats, so its line is stable while read.
  a_no_beat_in_pipe :
  assert property (@(posedge clk) disable iff (!rst_n)
      xbar_srsp_valid |-> !inpipe_q[xbar_srsp_core]);

endmodule

bind cl2_wbslot cl2_wbslot_chk u_cl2_wbslot_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .pick_v_q       (pick_v_q),
    .slot_p2_q      (slot_p2_q),
    .pipe_p3_slot   (pipe_p3_slot),
    .inpipe_q       (inpipe_q),
    .xbar_srsp_valid(xbar_srsp_valid),
    .xbar_srsp_core (xbar_srsp_core)
);
