module cl2_amo_alu_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       pipe_amo_valid,
    input logic [3:0] pipe_amo_op,
    input logic       pipe_amo_size,
    input logic [3:0] pipe_amo_index,
    input logic       amo_valid_c1
);

  localparam int LATENCY = 1;
  localparam logic [3:0] LAST_OP = 4'd8;

  // OPERATION
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(pipe_amo_valid))
  else $error("cl2_amo_alu: pipe_amo_valid unknown");

  a_op_legal :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_amo_valid |-> !$isunknown(
      {pipe_amo_op, pipe_amo_size, pipe_amo_index}
  ) && pipe_amo_op <= LAST_OP)
  else $error("cl2_amo_alu: illegal operation %0d", pipe_amo_op);

  a_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_amo_valid && pipe_amo_size |-> !pipe_amo_index[0])
  else $error("cl2_amo_alu: 64-bit operation on an odd 32-bit index");

  // LATENCY
  a_result_returns :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_amo_valid |-> ##LATENCY amo_valid_c1)
  else $error("cl2_amo_alu: result missing one cycle after the operation");

  a_no_spurious_result :
  assert property (@(posedge clk) disable iff (!rst_n) amo_valid_c1 |-> $past(
      pipe_amo_valid, LATENCY
  ))
  else $error("cl2_amo_alu: result without an operation");

endmodule

bind cl2_amo_alu cl2_amo_alu_chk u_cl2_amo_alu_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .pipe_amo_valid(pipe_amo_valid),
    .pipe_amo_op   (pipe_amo_op),
    .pipe_amo_size (pipe_amo_size),
    .pipe_amo_index(pipe_amo_index),
    .amo_valid_c1  (amo_valid_c1)
);
