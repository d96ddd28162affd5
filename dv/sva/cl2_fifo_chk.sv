module cl2_fifo_chk #(
    parameter int DEPTH   = 2,
    parameter int WIDTH   = 8,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count
);

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  // CONTROL INPUTS KNOWN
  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_valid, out_ready}))
  else $error("cl2_fifo: in_valid or out_ready unknown");

  // OVERFLOW AND UNDERFLOW
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH)
  else $error("cl2_fifo: count %0d above depth %0d", count, DEPTH);

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) (count == DEPTH) |-> !in_ready)
  else $error("cl2_fifo: overflow, ready while full");

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (count == 0) |-> !out_valid)
  else $error("cl2_fifo: underflow, valid while empty");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 count == $past(
      count
  ) + COUNT_W'($past(
      push
  )) - COUNT_W'($past(
      pop
  )))
  else $error("cl2_fifo: count does not follow push and pop");

  // OUTPUT HELD UNTIL TAKEN
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("cl2_fifo: head changed before it was taken");

endmodule

bind cl2_fifo cl2_fifo_chk #(
    .DEPTH  (DEPTH),
    .WIDTH  (WIDTH),
    .COUNT_W(COUNT_W)
) u_cl2_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
