// Two-port SRAM wrapper, one read and one write port, with input and read registers.
module cl2_ram_1r1w #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1  // derived, leave at default
) (
    input  wire              clk,
    // Access cycle t is the cycle in which a port's enable and address are
    // driven. They are sampled at the clock edge that ends t and the array is
    // accessed in t+1.
    input  wire              re,
    input  wire [ADDR_W-1:0] raddr,
    output wire [ WIDTH-1:0] rdata,  // valid in t+2, held until the next read
    input  wire              we,     // row written at the end of t+1
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata
);

  // INPUT REGISTERS
  // Not reset, like the macro's own input latches. The caller keeps re and we
  // low while it is in reset.
  reg              re_q;
  reg [ADDR_W-1:0] raddr_q;
  reg              we_q;
  reg [ADDR_W-1:0] waddr_q;
  reg [ WIDTH-1:0] wdata_q;

  always @(posedge clk) begin
    re_q <= re;
    we_q <= we;
    if (re) begin
      raddr_q <= raddr;
    end
    if (we) begin
      waddr_q <= waddr;
      wdata_q <= wdata;
    end
  end

  // ARRAY AND READ REGISTER
  // A read and a write of one row accessed in the same cycle return the old
  // row, because both use the value before the clock edge.
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;

  always @(posedge clk) begin
    if (we_q) begin
      mem[waddr_q] <= wdata_q;
    end
    if (re_q) begin
      rdata_q <= mem[raddr_q];
    end
  end

  assign rdata = rdata_q;

endmodule
