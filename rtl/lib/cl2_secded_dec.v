// Hsiao (72,64) SECDED checker and corrector.
module cl2_secded_dec (
    data,
    check,
    corrected,
    single_err,
    double_err,
    syndrome
);

  localparam integer DATA_W = 64;
  localparam integer CHECK_W = 8;

  input wire [DATA_W-1:0] data;
  input wire [CHECK_W-1:0] check;
  output wire [DATA_W-1:0] corrected;
  output wire single_err;  // one bit flipped, corrected
  output wire double_err;  // uncorrectable, data passed as read
  output wire [CHECK_W-1:0] syndrome;

  // SYNDROME
  wire [CHECK_W-1:0] expected;

  cl2_secded_enc u_enc (
      .data (data),
      .check(expected)
  );

  assign syndrome = expected ^ check;

  // DATA BIT CORRECTION
  // The column of data bit i is the check code of a word with only bit i set,
  // so the matrix is written once, in the encoder, and folds to constants here.
  wire [DATA_W-1:0] flip;

  genvar i;
  generate
    for (i = 0; i < DATA_W; i = i + 1) begin : g_bit
      wire [CHECK_W-1:0] column;

      cl2_secded_enc u_column (
          .data ({{(DATA_W - 1) {1'b0}}, 1'b1} << i),
          .check(column)
      );

      assign flip[i] = (syndrome == column);
    end
  endgenerate

  assign corrected = data ^ flip;

  // CLASSIFICATION
  // An odd syndrome that matches no column (three or more flips) is reported
  // as uncorrectable, never as single.
  wire check_bit_err = (syndrome != {CHECK_W{1'b0}})
                     && ((syndrome & (syndrome - 1'b1)) == {CHECK_W{1'b0}});

  assign single_err = (|flip) || check_bit_err;
  assign double_err = (syndrome != {CHECK_W{1'b0}}) && !single_err;

endmodule
