module cl2_bank_rmw_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         rmw_in_valid,
    input logic [  1:0] rmw_in_kind,
    input logic [  4:0] rmw_in_mshr,
    input logic [511:0] rmw_in_line,
    input logic [  7:0] rmw_in_uncorr,
    input logic [  7:0] rmw_in_corr,
    input logic [  3:0] rmw_in_amo_op,
    input logic         rmw_in_amo_size,
    input logic [  5:0] rmw_in_offset,
    input logic         rmw_out_valid,
    input logic [  1:0] rmw_out_kind,
    input logic [  4:0] rmw_out_mshr,
    input logic [511:0] rmw_out_line,
    input logic         rmw_out_write,
    input logic [  1:0] rmw_out_err,
    input logic [ 63:0] rmw_out_old
);

  localparam int LATENCY = 2;
  localparam logic [1:0] KIND_AMO = 2'd0;
  localparam logic [1:0] KIND_SCRUB = 2'd2;
  localparam logic [3:0] LAST_OP = 4'd8;
  localparam logic [1:0] OKAY = 2'd0;
  localparam logic [1:0] BUS_ERR = 2'd1;
  localparam logic [1:0] ECC_ERR = 2'd2;

  // OPERATION
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rmw_in_valid))
  else $error("cl2_bank_rmw: rmw_in_valid unknown");

  a_fields_known :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_in_valid |-> !$isunknown(
      {rmw_in_kind, rmw_in_mshr, rmw_in_uncorr, rmw_in_corr}
  ))
  else $error("cl2_bank_rmw: operation fields unknown");

  a_kind_legal :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_in_valid |-> rmw_in_kind <= KIND_SCRUB)
  else $error("cl2_bank_rmw: unknown kind %0d", rmw_in_kind);

  a_amo_legal :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_in_valid && rmw_in_kind == KIND_AMO |->
    !$isunknown(
      {rmw_in_amo_op, rmw_in_amo_size, rmw_in_offset}
  ) && rmw_in_amo_op <= LAST_OP)
  else $error("cl2_bank_rmw: illegal AMO operation %0d", rmw_in_amo_op);

  a_flags_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_in_valid |-> (rmw_in_uncorr & rmw_in_corr) == 0)
  else $error("cl2_bank_rmw: a word flagged both corrected and uncorrectable");

  // LATENCY
  a_result_returns :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_in_valid |-> ##LATENCY rmw_out_valid)
  else $error("cl2_bank_rmw: result missing two cycles after the operation");

  a_no_spurious_result :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_out_valid |-> $past(
      rmw_in_valid, LATENCY
  ))
  else $error("cl2_bank_rmw: result without an operation");

  a_tags_returned :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_out_valid |-> rmw_out_kind == $past(
      rmw_in_kind, LATENCY
  ) && rmw_out_mshr == $past(
      rmw_in_mshr, LATENCY
  ))
  else $error("cl2_bank_rmw: kind or MSHR changed on the way through");

  // RESULT
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    !rmw_out_valid |-> !rmw_out_write && rmw_out_err == OKAY)
  else $error("cl2_bank_rmw: write or status without a result");

  a_error_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_out_err != OKAY |-> !rmw_out_write)
  else $error("cl2_bank_rmw: write with status %0d", rmw_out_err);

  a_ecc_err_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
    rmw_out_valid && rmw_out_err == ECC_ERR |-> $past(
      rmw_in_uncorr, LATENCY
  ) != 0)
  else $error("cl2_bank_rmw: ECC_ERR without an uncorrectable word");

  a_uncorr_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_out_valid && $past(
      rmw_in_uncorr, LATENCY
  ) != 0 |-> !rmw_out_write && rmw_out_err != OKAY)
  else $error("cl2_bank_rmw: line with an uncorrectable word written or answered OKAY");

  a_bus_err_amo_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    rmw_out_valid && rmw_out_err == BUS_ERR |-> rmw_out_kind == KIND_AMO)
  else $error("cl2_bank_rmw: BUS_ERR on a merge or scrub");

  a_unwritten_line_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
    rmw_out_valid && !rmw_out_write |-> rmw_out_line == $past(
      rmw_in_line, LATENCY
  ))
  else $error("cl2_bank_rmw: line changed without a write");

  a_scrub_line_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
    rmw_out_valid && rmw_out_kind == KIND_SCRUB |-> rmw_out_line == $past(
      rmw_in_line, LATENCY
  ))
  else $error("cl2_bank_rmw: scrub changed the line");

  a_old_only_for_amo :
  assert property (@(posedge clk) disable iff (!rst_n)
    rmw_out_valid && !(rmw_out_kind == KIND_AMO && rmw_out_write) |-> rmw_out_old == 0)
  else $error("cl2_bank_rmw: old value on a result that is no executed AMO");

endmodule

bind cl2_bank_rmw cl2_bank_rmw_chk u_cl2_bank_rmw_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .rmw_in_valid   (rmw_in_valid),
    .rmw_in_kind    (rmw_in_kind),
    .rmw_in_mshr    (rmw_in_mshr),
    .rmw_in_line    (rmw_in_line),
    .rmw_in_uncorr  (rmw_in_uncorr),
    .rmw_in_corr    (rmw_in_corr),
    .rmw_in_amo_op  (rmw_in_amo_op),
    .rmw_in_amo_size(rmw_in_amo_size),
    .rmw_in_offset  (rmw_in_offset),
    .rmw_out_valid  (rmw_out_valid),
    .rmw_out_kind   (rmw_out_kind),
    .rmw_out_mshr   (rmw_out_mshr),
    .rmw_out_line   (rmw_out_line),
    .rmw_out_write  (rmw_out_write),
    .rmw_out_err    (rmw_out_err),
    .rmw_out_old    (rmw_out_old)
);
