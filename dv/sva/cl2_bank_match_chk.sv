// Bound checker for the P3 victim choice.
module cl2_bank_match_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] vway_p3,
    input logic        vvalid_p3,
    input logic [15:0] invalid_p3
);

  // The valid bit is derived apart from the walk and must match the way the
  // walk chose.
  a_victim_valid :
  assert property (@(posedge clk) disable iff (!rst_n) vvalid_p3 == !invalid_p3[vway_p3]);

endmodule

bind cl2_bank_match cl2_bank_match_chk u_cl2_bank_match_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .vway_p3   (vway_p3),
    .vvalid_p3 (vvalid_p3),
    .invalid_p3(invalid_p3)
);
