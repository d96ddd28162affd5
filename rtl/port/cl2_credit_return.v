// Credit return toward a core, at most one credit per cycle.
module cl2_credit_return #(
    parameter integer INIT  = 1,
    parameter integer CNT_W = 4,
    parameter integer INC_W = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             enable,
    input  wire [INC_W-1:0] release_count,
    output reg              credit
);

  reg  [CNT_W-1:0] owed;

  wire [CNT_W-1:0] owed_total;
  wire             send;

  assign owed_total = owed + {{(CNT_W - INC_W) {1'b0}}, release_count};
  assign send       = enable && (owed_total != {CNT_W{1'b0}});

  // A release in this cycle may go out at once, so a taken message gets its
  // credit back in the next cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed   <= INIT[CNT_W-1:0];
      credit <= 1'b0;
    end else begin
      owed   <= owed_total - {{(CNT_W - 1) {1'b0}}, send};
      credit <= send;
    end
  end

endmodule
