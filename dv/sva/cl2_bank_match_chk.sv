// Bound checker for the P3 victim choice and the registered pins.
module cl2_bank_match_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  3:0] vway_p3,
    input logic         vvalid_p3,
    input logic [ 15:0] invalid_p3,
    input logic [ 31:0] set_match_p2,
    input logic [ 31:0] set_match_p3,
    input logic [ 31:0] mshr_pin_v,
    input logic [127:0] mshr_pin_way_flat,
    input logic [ 15:0] pins_p3,
    input logic [ 15:0] table_pins_p3,
    input logic         hit_p4,
    input logic         vfound_p4,
    input logic [ 15:0] pins_p4
);

  // The valid bit is derived apart from the walk and must match the way the
  // walk chose.
  a_victim_valid :
  assert property (@(posedge clk) disable iff (!rst_n) vvalid_p3 == !invalid_p3[vway_p3]);

  // PINS FROM THE TABLE
  // The pins decoded from the table in the current cycle, over the MSHRs
  // that matched the set at P2.
  logic [31:0] set_match_p4;
  logic [15:0] table_p3;
  logic [15:0] table_p4;

  always @(posedge clk) set_match_p4 <= set_match_p3;

  always_comb begin
    table_p3 = '0;
    table_p4 = '0;
    for (int m = 0; m < 32; m++) begin
      if (set_match_p3[m] && mshr_pin_v[m]) table_p3[mshr_pin_way_flat[m*4+:4]] = 1'b1;
      if (set_match_p4[m] && mshr_pin_v[m]) table_p4[mshr_pin_way_flat[m*4+:4]] = 1'b1;
    end
  end

  // The victim choice may see more pins than the table holds, never fewer.
  a_pins_p3_cover :
  assert property (@(posedge clk) disable iff (!rst_n) (table_p3 & ~pins_p3) == '0)
  else $error("cl2_bank_match: P3 pins %h miss table pins %h", pins_p3, table_p3);

  // An operation at P4 that neither hit nor found a way pins nothing, so the
  // victim choice behind it, at P3 and at P2, sees only the table's pins.
  logic [15:0] table_p2;
  logic [15:0] table_q;
  logic noway_q;

  always_comb begin
    table_p2 = '0;
    for (int m = 0; m < 32; m++) begin
      if (set_match_p2[m] && mshr_pin_v[m]) table_p2[mshr_pin_way_flat[m*4+:4]] = 1'b1;
    end
  end

  always @(posedge clk) begin
    table_q <= table_p2;
    noway_q <= !hit_p4 && !vfound_p4;
  end

  a_noway_no_pin_p3 :
  assert property (@(posedge clk) disable iff (!rst_n) (!hit_p4 && !vfound_p4) |-> pins_p3 == table_pins_p3)
  else $error("cl2_bank_match: P3 pins %h behind no way, registered %h", pins_p3, table_pins_p3);

  a_noway_no_pin_p2 :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 noway_q |-> table_pins_p3 == table_q)
  else $error("cl2_bank_match: P2 pins %h behind no way, table %h", table_pins_p3, table_q);

  // The P4 pins are exact.
  a_pins_p4_exact :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 pins_p4 == table_p4)
  else $error("cl2_bank_match: P4 pins %h, table %h", pins_p4, table_p4);

endmodule

bind cl2_bank_match cl2_bank_match_chk u_cl2_bank_match_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .vway_p3          (vway_p3),
    .vvalid_p3        (vvalid_p3),
    .invalid_p3       (invalid_p3),
    .set_match_p2     (set_match_p2),
    .set_match_p3     (set_match_p3),
    .mshr_pin_v       (mshr_pin_v),
    .mshr_pin_way_flat(mshr_pin_way_flat),
    .pins_p3          (pins_p3),
    .table_pins_p3    (table_pins_p3),
    .hit_p4           (hit_p4),
    .vfound_p4        (vfound_p4),
    .pins_p4          (pins_p4)
);
