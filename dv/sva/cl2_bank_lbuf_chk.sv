// Bound checkers for the snooping-hit captures into line buffer B and its write port.
module cl2_bank_lbuf_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         cap_due,
    input logic [  3:0] cap_early_q,
    input logic [  1:0] cap_wr_v_q,
    input logic         cap_hold_v_q,
    input logic         cap_write,
    input logic         srp_lbb_we_p4,
    input logic [511:0] dat_rd_line
);

  // CAPTURE WRITE
  // The write is due one cycle after a result from the P4 read and two after
  // one from the early read, so the read register must hold the line that
  // long, and two captures must never be written in one cycle. A capture
  // that yields to an SRSP message is written in the next cycle, alone.
  a_write_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_wr_v_q[0] |-> $past(cap_due && !cap_early_q[0]) || $past(cap_due && cap_early_q[0], 2));
  a_yield_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_hold_v_q |-> !cap_wr_v_q[0] && !srp_lbb_we_p4 && $past(cap_wr_v_q[0] && srp_lbb_we_p4));
  a_write_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(cap_wr_v_q[1] && cap_due && !cap_early_q[0]));
  a_line_held_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_due && cap_early_q[0] |=> $stable(dat_rd_line) ##1 $stable(dat_rd_line));
  a_line_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_due && !cap_early_q[0] |=> $stable(dat_rd_line));
  a_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(cap_write && srp_lbb_we_p4));

endmodule

// The bank muxes the merge-path result onto the same write port, so the two
// writers must never meet.
module cl2_bank_lbb_chk (
    input logic clk,
    input logic rst_n,
    input logic pipe_lbb_we,
    input logic mrg_lbb_we
);

  a_lbb_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(pipe_lbb_we && mrg_lbb_we))
  else $error("cl2_bank: a capture or SRSP write and a merge result write line buffer B together");

endmodule

bind cl2_bank_lbuf cl2_bank_lbuf_chk u_cl2_bank_lbuf_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .cap_due      (cap_due),
    .cap_early_q  (cap_early_q),
    .cap_wr_v_q   (cap_wr_v_q),
    .cap_hold_v_q (cap_hold_v_q),
    .cap_write    (cap_write),
    .srp_lbb_we_p4(srp_lbb_we_p4),
    .dat_rd_line  (dat_rd_line)
);

bind cl2_bank cl2_bank_lbb_chk u_cl2_bank_lbb_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .pipe_lbb_we(pipe_lbb_we),
    .mrg_lbb_we (mrg_lbb_we)
);
