package secded_ref_pkg;

  localparam int DATA_W = 64;
  localparam int CHECK_W = 8;
  localparam int CODE_W = DATA_W + CHECK_W;

  // Code positions 0-63 are data bits and 64-71 are check bits 0-7.
  // The columns are built from the Hsiao construction: the 56 weight-3 bytes
  // in ascending order, then 8'h1F rotated left by 0 to 7, then the unit
  // columns of the check bits.
  logic [CHECK_W-1:0] column[CODE_W];
  int position_of[256];  // syndrome to flipped position, -1 if none
  bit built = 1'b0;

  // Returns an empty string when the columns form a valid Hsiao code.
  function automatic string build();
    int n = 0;
    for (int a = 0; a < CHECK_W; a++)
    for (int b = a + 1; b < CHECK_W; b++)
    for (int c = b + 1; c < CHECK_W; c++) begin
      column[n] = CHECK_W'((1 << a) | (1 << b) | (1 << c));
      n++;
    end
    for (int k = 0; k < CHECK_W; k++) begin
      column[n] = CHECK_W'((8'h1F << k) | (8'h1F >> (CHECK_W - k)));
      n++;
    end
    for (int r = 0; r < CHECK_W; r++) begin
      column[n] = CHECK_W'(1 << r);
      n++;
    end
    for (int s = 0; s < 256; s++) position_of[s] = -1;
    for (int p = 0; p < CODE_W; p++) begin
      if (position_of[column[p]] != -1)
        return $sformatf("reference columns %0d and %0d equal", position_of[column[p]], p);
      if ($countones(column[p]) % 2 != 1) return $sformatf("reference column %0d even", p);
      position_of[column[p]] = p;
    end
    built = 1'b1;
    return "";
  endfunction

  function automatic logic [CHECK_W-1:0] check_of(logic [DATA_W-1:0] data);
    logic [CHECK_W-1:0] check = '0;
    for (int i = 0; i < DATA_W; i++) if (data[i]) check ^= column[i];
    return check;
  endfunction

  // Decodes a stored word whose code positions in flips differ from the
  // clean codeword of stored data and check bits.
  typedef struct {
    logic [DATA_W-1:0]  data;
    logic [CHECK_W-1:0] syndrome;
    bit                 single;
    bit                 double;
  } decode_t;

  function automatic decode_t decode(logic [DATA_W-1:0] data, logic [CHECK_W-1:0] check);
    decode_t result;
    int position;
    result.syndrome = check_of(data) ^ check;
    position = position_of[result.syndrome];
    result.single = (result.syndrome != 0) && (position >= 0);
    result.double = (result.syndrome != 0) && (position < 0);
    result.data = data;
    if (result.single && position < DATA_W) result.data[position] ^= 1'b1;
    return result;
  endfunction

endpackage
