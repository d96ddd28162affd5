// Hsiao (72,64) SECDED check bit generator.
module cl2_secded_enc (
    data,
    check
);

  localparam integer DATA_W = 64;
  localparam integer CHECK_W = 8;

  input wire [DATA_W-1:0] data;
  output wire [CHECK_W-1:0] check;

  // CHECK MATRIX ROWS
  // Data columns 0-55 are the weight-3 bytes in ascending order of their set
  // bits and columns 56-63 are 8'h1F rotated left by 0-7, which gives every
  // row 26 ones. Check bit r has the column with only bit r set.
  localparam [DATA_W-1:0] ROW0 = 64'hF1000000001FFFFF;
  localparam [DATA_W-1:0] ROW1 = 64'hE300000FFFE0003F;
  localparam [DATA_W-1:0] ROW2 = 64'hC7003FF003E007C1;
  localparam [DATA_W-1:0] ROW3 = 64'h8F0FC0F03C207842;
  localparam [DATA_W-1:0] ROW4 = 64'h1F71C711C4438884;
  localparam [DATA_W-1:0] ROW5 = 64'h3EB65926488C9108;
  localparam [DATA_W-1:0] ROW6 = 64'h7CDAAA4A91152210;
  localparam [DATA_W-1:0] ROW7 = 64'hF8ED348D221A4420;

  assign check[0] = ^(data & ROW0);
  assign check[1] = ^(data & ROW1);
  assign check[2] = ^(data & ROW2);
  assign check[3] = ^(data & ROW3);
  assign check[4] = ^(data & ROW4);
  assign check[5] = ^(data & ROW5);
  assign check[6] = ^(data & ROW6);
  assign check[7] = ^(data & ROW7);

endmodule
