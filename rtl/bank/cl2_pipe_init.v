// Tag initialization walk through every set after reset.
module cl2_pipe_init #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512
) (
    clk,
    rst_n,
    init_done,
    init_set
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  /* verilator lint_off UNUSEDSIGNAL */  // the bank hash ignores bank bits above the bank count
  `include "cl2_defs.vh"
  `include "cl2_geom.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  // PORTS
  input wire clk;
  input wire rst_n;
  output reg init_done;
  output reg [CL2_SET_W-1:0] init_set;

  localparam integer LAST_SET_I = SETS - 1;
  localparam [CL2_SET_W-1:0] LAST_SET = LAST_SET_I[CL2_SET_W-1:0];

  // SET WALK
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
      init_set  <= {CL2_SET_W{1'b0}};
    end else if (!init_done) begin
      init_set <= init_set + 1'b1;
      if (init_set == LAST_SET) begin
        init_done <= 1'b1;
      end
    end
  end

endmodule
