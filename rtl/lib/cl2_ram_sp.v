// Single-port SRAM wrapper with input and read registers.
module cl2_ram_sp #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1  // derived, leave at default
) (
    input  wire              clk,
    // Access cycle t is the cycle in which en, we, addr and wdata are driven.
    // They are sampled at the clock edge that ends t and the array is
    // accessed in t+1.
    input  wire              en,
    input  wire              we,     // row written at the end of t+1
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata   // valid in t+2, held until the next read
);

  // INPUT REGISTER
  // Not reset, like the macro's own input latches. The caller keeps en low
  // while it is in reset.
  reg              en_q;
  reg              we_q;
  reg [ADDR_W-1:0] addr_q;
  reg [ WIDTH-1:0] wdata_q;

  always @(posedge clk) begin
    en_q <= en;
    if (en) begin
      we_q    <= we;
      addr_q  <= addr;
      wdata_q <= wdata;
    end
  end

  // ARRAY AND READ REGISTER
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;

  always @(posedge clk) begin
    if (en_q) begin
      if (we_q) begin
        mem[addr_q] <= wdata_q;
      end else begin
        rdata_q <= mem[addr_q];
      end
    end
  end

  assign rdata = rdata_q;

endmodule
