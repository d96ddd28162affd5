// Behavioural model of the ASAP7 fakeregfile_128x64 macro for gate-level simulation.
module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  localparam integer DEPTH = 128;
  localparam integer WIDTH = 64;

  reg     [WIDTH-1:0] mem [0:DEPTH-1];
  integer             row;

  // A read and a write of one row at one edge return the old row. An
  // unknown enable or address makes unknown whatever the access could have
  // changed, so X from before reset is never hidden.
  always @(posedge rclk) begin
    if (ren_in !== 1'b0) begin
      rdata_out <= (ren_in === 1'b1) ? mem[raddr_in] : {WIDTH{1'bx}};
    end
  end

  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if (^waddr_in === 1'bx) begin
        for (row = 0; row < DEPTH; row = row + 1) mem[row] <= {WIDTH{1'bx}};
      end else if (wen_in === 1'b1) begin
        mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      end else begin
        mem[waddr_in] <= mem[waddr_in] ^ (wmask_in & {WIDTH{1'bx}});
      end
    end
  end

endmodule
