module cl2_ram_1r1w_chk #(
    parameter int DEPTH  = 64,
    parameter int ADDR_W = 6
) (
    input logic              clk,
    input logic              re,
    input logic [ADDR_W-1:0] raddr,
    input logic              we,
    input logic [ADDR_W-1:0] waddr
);

  // ADDRESS RANGE
  a_raddr_in_range :
  assert property (@(posedge clk) re |-> raddr < DEPTH)
  else $error("cl2_ram_1r1w: read row %0d outside depth %0d", raddr, DEPTH);

  a_waddr_in_range :
  assert property (@(posedge clk) we |-> waddr < DEPTH)
  else $error("cl2_ram_1r1w: write row %0d outside depth %0d", waddr, DEPTH);

endmodule

bind cl2_ram_1r1w cl2_ram_1r1w_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_cl2_ram_1r1w_chk (
    .clk  (clk),
    .re   (re),
    .raddr(raddr),
    .we   (we),
    .waddr(waddr)
);
