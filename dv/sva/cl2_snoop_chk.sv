// Bound checker for the snoop engine and its tracker hold.
module cl2_snoop_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        bank_snp_valid,
    input logic [ 2:0] bank_snp_core,
    input logic [ 0:0] bank_snp_opcode,
    input logic [37:0] bank_snp_addr,
    input logic [ 7:0] bank_snp_stag,
    input logic [ 7:0] xbar_snp_ready,
    input logic        send,
    input logic [ 2:0] send_core,
    input logic [ 7:0] busy_q,
    input logic [ 7:0] trk_block,
    input logic        pipe_p4_snp_close,
    input logic [ 5:0] pipe_p4_snp_close_idx,
    input logic [ 7:0] close_outst,
    input logic [ 2:0] pipe_p4_core,
    input logic        pipe_p4_snp_new,
    input logic [ 5:0] pipe_p4_snp_idx,
    input logic [39:0] valid_q,
    input logic        pick_v,
    input logic [ 5:0] pick,
    input logic [39:0] after_q
);

  // SNOOP OUTPUT HANDSHAKE
  a_snp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bank_snp_valid && !xbar_snp_ready[bank_snp_core]) |=>
      bank_snp_valid && $stable(
      bank_snp_core
  ) && $stable(
      bank_snp_addr
  ) && $stable(
      bank_snp_stag
  ) && $stable(
      bank_snp_opcode
  ));

  // One snoop per core at a time, never to a core holding a grant of the line.
  a_one_per_core :
  assert property (@(posedge clk) disable iff (!rst_n) send |-> !busy_q[send_core]);
  a_tracker_hold :
  assert property (@(posedge clk) disable iff (!rst_n) send |-> !trk_block[send_core]);

  // A response closes only an outstanding snoop, of its own core and entry.
  a_close_busy :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_p4_snp_close |-> busy_q[pipe_p4_core]);
  a_close_outst :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_p4_snp_close |-> (pipe_p4_snp_close_idx < 6'd40) && close_outst[pipe_p4_core]);

  // A table entry is set up only when free.
  a_new_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_p4_snp_new |-> !valid_q[pipe_p4_snp_idx]);

  // The pointer mask holds the entries above the last pick.
  a_after_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_v |=> after_q == ({40{1'b1}} << (7'($past(pick)) + 7'd1)));
  a_after_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !pick_v |=> $stable(after_q));

endmodule

bind cl2_snoop cl2_snoop_chk u_cl2_snoop_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .bank_snp_valid       (bank_snp_valid),
    .bank_snp_core        (bank_snp_core),
    .bank_snp_opcode      (bank_snp_opcode),
    .bank_snp_addr        (bank_snp_addr),
    .bank_snp_stag        (bank_snp_stag),
    .xbar_snp_ready       (xbar_snp_ready),
    .send                 (send),
    .send_core            (send_core),
    .busy_q               (busy_q),
    .trk_block            (trk_block),
    .pipe_p4_snp_close    (pipe_p4_snp_close),
    .pipe_p4_snp_close_idx(pipe_p4_snp_close_idx),
    .close_outst          (outst_q[pipe_p4_snp_close_idx]),
    .pipe_p4_core         (pipe_p4_core),
    .pipe_p4_snp_new      (pipe_p4_snp_new),
    .pipe_p4_snp_idx      (pipe_p4_snp_idx),
    .valid_q              (valid_q),
    .pick_v               (pick_v),
    .pick                 (pick),
    .after_q              (after_q)
);
