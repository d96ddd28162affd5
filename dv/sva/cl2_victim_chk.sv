// Bound checker for the victim buffer, its line RAMs and its writeback port.
module cl2_victim_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  7:0] valid_q,
    input logic [  7:0] claim_q,
    input logic [  7:0] writing_q,
    input logic         take_p1_q,
    input logic [  2:0] take_idx_p1_q,
    input logic [  2:0] pipe_p3_take_idx,
    input logic         pipe_p4_vic_drop,
    input logic [  2:0] pipe_p4_vic_drop_idx,
    input logic         update,
    input logic [  2:0] pipe_p4_vic_upd_idx,
    input logic         bank_aw_valid,
    input logic [ 37:0] bank_aw_line,
    input logic         axm_aw_ready,
    input logic         bank_w_valid,
    input logic [255:0] bank_w_data,
    input logic         bank_w_last,
    input logic         axm_w_ready,
    input logic [  1:0] take_rd_q,
    input logic [  1:0] wb_rd_q,
    input logic         vic_ram_ecc_v,
    input logic         vic_ram_ecc_uncorr,
    input logic [  2:0] vic_ram_ecc_idx
);

  // TAKE READ
  // The install of a taken line reads the RAMs at P1 from its own copy of
  // the victim number, which must be the one the pipeline carries at P3.
  a_take_tracked :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_p1_q |-> ##2 pipe_p3_take_idx == $past(take_idx_p1_q, 2));
  a_take_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_p4_vic_drop |->
      $past(take_p1_q, 3) && $past(take_idx_p1_q, 3) == pipe_p4_vic_drop_idx);
  a_take_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_p1_q |-> valid_q[take_idx_p1_q] && claim_q[take_idx_p1_q]);

  // The copy of a line is chosen when its read is issued, so no L1 data may
  // arrive once the line is being written back or has been handed over.
  a_update_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      update |-> !writing_q[pipe_p4_vic_upd_idx] && !claim_q[pipe_p4_vic_upd_idx]);

  // RAM READ ERRORS
  // An event follows the data cycle of a read, and the entry it names still
  // holds its line.
  a_ram_event_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      vic_ram_ecc_v |-> $past(take_rd_q[1] || wb_rd_q[1]) && valid_q[vic_ram_ecc_idx]);
  a_ram_event_kind :
  assert property (@(posedge clk) disable iff (!rst_n) vic_ram_ecc_uncorr |-> vic_ram_ecc_v);

  // AXI WRITE
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bank_aw_valid && !axm_aw_ready) |=> bank_aw_valid && $stable(bank_aw_line));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bank_w_valid && !axm_w_ready) |=>
      bank_w_valid && $stable(bank_w_data) && $stable(bank_w_last));

endmodule

bind cl2_victim cl2_victim_chk u_cl2_victim_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .valid_q            (valid_q),
    .claim_q            (claim_q),
    .writing_q          (writing_q),
    .take_p1_q          (take_p1_q),
    .take_idx_p1_q      (take_idx_p1_q),
    .pipe_p3_take_idx   (pipe_p3_take_idx),
    .pipe_p4_vic_drop   (pipe_p4_vic_drop),
    .pipe_p4_vic_drop_idx(pipe_p4_vic_drop_idx),
    .update             (update),
    .pipe_p4_vic_upd_idx(pipe_p4_vic_upd_idx),
    .bank_aw_valid      (bank_aw_valid),
    .bank_aw_line       (bank_aw_line),
    .axm_aw_ready       (axm_aw_ready),
    .bank_w_valid       (bank_w_valid),
    .bank_w_data        (bank_w_data),
    .bank_w_last        (bank_w_last),
    .axm_w_ready        (axm_w_ready),
    .take_rd_q          (take_rd_q),
    .wb_rd_q            (wb_rd_q),
    .vic_ram_ecc_v      (vic_ram_ecc_v),
    .vic_ram_ecc_uncorr (vic_ram_ecc_uncorr),
    .vic_ram_ecc_idx    (vic_ram_ecc_idx)
);

// The line buffer checkers come in with this file, which every bank and top
// testbench already lists.
`include "dv/sva/cl2_bank_lbuf_chk.sv"
