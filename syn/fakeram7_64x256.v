// Behavioural model of the ASAP7 fakeram7_64x256 macro for gate-level simulation.
module fakeram7_64x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  5:0] addr_in,
    input  wire [255:0] wd_in,
    output reg  [255:0] rd_out
);

  localparam integer DEPTH = 64;
  localparam integer WIDTH = 256;

  reg     [WIDTH-1:0] mem [0:DEPTH-1];
  integer             row;

  // An unknown enable or address makes unknown whatever the access could
  // have changed, so X from before reset is never hidden.
  always @(posedge clk) begin
    if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      if (^addr_in === 1'bx) begin
        for (row = 0; row < DEPTH; row = row + 1) mem[row] <= {WIDTH{1'bx}};
      end else begin
        mem[addr_in] <= (ce_in === 1'b1 && we_in === 1'b1) ? wd_in : {WIDTH{1'bx}};
      end
    end
    if (ce_in !== 1'b0 && we_in !== 1'b1) begin
      rd_out <= (ce_in === 1'b1 && we_in === 1'b0) ? mem[addr_in] : {WIDTH{1'bx}};
    end
  end

endmodule
