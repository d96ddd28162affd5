module cl2_ram_sp_chk #(
    parameter int DEPTH  = 64,
    parameter int ADDR_W = 6
) (
    input logic              clk,
    input logic              en,
    input logic [ADDR_W-1:0] addr
);

  // ADDRESS RANGE
  a_addr_in_range :
  assert property (@(posedge clk) en |-> addr < DEPTH)
  else $error("cl2_ram_sp: row %0d outside depth %0d", addr, DEPTH);

endmodule

bind cl2_ram_sp cl2_ram_sp_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_cl2_ram_sp_chk (
    .clk (clk),
    .en  (en),
    .addr(addr)
);
