// Assertions for cl2_maint_walk.
module cl2_maint_walk_chk #(
    parameter int SET_W   = 9,
    parameter int COUNT_W = 14
) (
    input logic               clk,
    input logic               rst_n,
    input logic               walk_start,
    input logic               load_valid,
    input logic               req_valid,
    input logic [        2:0] req_op,
    input logic [       37:0] req_line,
    input logic [  SET_W-1:0] req_set,
    input logic [        3:0] req_way,
    input logic               take,
    input logic               done,
    input logic               walking,
    input logic [  SET_W+3:0] row,
    input logic               idle,
    input logic [COUNT_W-1:0] outstanding,
    input logic [COUNT_W-1:0] finished
);

  localparam logic [COUNT_W-1:0] ROWS = COUNT_W'((1 << SET_W) * 16);

  // OFFER
  a_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !take |=> req_valid && $stable(
      {req_op, req_line, req_set, req_way}
  ))
  else $error("cl2_maint_walk: offer dropped or changed before it was taken");

  a_walk_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    walking && take && !(&row) |=> req_valid && {req_set, req_way} == $past(
      {req_set, req_way}
  ) + 1'b1)
  else $error("cl2_maint_walk: next row not offered in the cycle after a take");

  a_load_idle :
  assert property (@(posedge clk) disable iff (!rst_n) walk_start || load_valid |-> idle)
  else $error("cl2_maint_walk: new work loaded while busy");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {req_valid, req_op, req_line, req_set, req_way}
  ))
  else $error("cl2_maint_walk: offer unknown");

  // COMPLETIONS
  a_done_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> outstanding != '0)
  else $error("cl2_maint_walk: completion with no operation outstanding");

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= ROWS && finished <= ROWS)
  else $error("cl2_maint_walk: count beyond the rows of the bank");

  a_finished_grows :
  assert property (@(posedge clk) disable iff (!rst_n) !walk_start |=> finished >= $past(finished))
  else $error("cl2_maint_walk: finished count went down");

endmodule

bind cl2_maint_walk cl2_maint_walk_chk #(
    .SET_W  (CL2_SET_W),
    .COUNT_W(COUNT_W)
) u_cl2_maint_walk_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .walk_start (mnt_walk_start),
    .load_valid (mnt_load_valid),
    .req_valid  (mnt_req_valid),
    .req_op     (mnt_req_op),
    .req_line   (mnt_req_line),
    .req_set    (mnt_req_set),
    .req_way    (mnt_req_way),
    .take       (take),
    .done       (bank_mnt_done),
    .walking    (walking_q),
    .row        (row_q),
    .idle       (mnt_walk_idle),
    .outstanding(outstanding_q),
    .finished   (finished_q)
);
