module secded_tb;

  import secded_ref_pkg::*;

  localparam int MAX_CYCLES = 400000;
  localparam int MAX_REPORTS = 10;

  // CLOCK AND WATCHDOG
  logic clk = 1'b0;
  int   cycle = 0;

  always #5ns clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $display("TEST FAILED: watchdog expired after %0d cycles", cycle);
      $fatal(1);
    end
  end

  // DUT
  logic [ DATA_W-1:0] enc_data;
  logic [CHECK_W-1:0] enc_check;
  logic [ DATA_W-1:0] dec_data;
  logic [CHECK_W-1:0] dec_check;
  logic [ DATA_W-1:0] dec_corrected;
  logic               dec_single;
  logic               dec_double;
  logic [CHECK_W-1:0] dec_syndrome;

  cl2_secded_enc u_enc (
      .data (enc_data),
      .check(enc_check)
  );

  cl2_secded_dec u_dec (
      .data      (dec_data),
      .check     (dec_check),
      .corrected (dec_corrected),
      .single_err(dec_single),
      .double_err(dec_double),
      .syndrome  (dec_syndrome)
  );

  // CHECKING
  int errors = 0;
  bit passed = 1'b0;
  int vectors = 0;

  function automatic void fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1);
  endfunction

  function automatic void mismatch(string what);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    case ($urandom_range(
        0, 7
    ))
      0: return '0;
      1: return '1;
      2: return {$urandom, $urandom} & {$urandom, $urandom};
      default: return {$urandom, $urandom};
    endcase
  endfunction

  // Encodes data, flips the listed code positions, decodes and compares with
  // the reference decision taken from the syndrome table.
  task automatic check_word(logic [DATA_W-1:0] data, int flips[$]);
    logic [ CODE_W-1:0] code;
    logic [CHECK_W-1:0] expected_check;
    logic [CHECK_W-1:0] expected_syndrome = '0;
    logic [ DATA_W-1:0] expected_data;
    logic               expected_single;
    logic               expected_double;
    int                 position;

    expected_check = check_of(data);

    @(negedge clk);
    enc_data = data;
    @(posedge clk);
    vectors++;
    if (enc_check !== expected_check)
      mismatch($sformatf("data %h check %h, expected %h", data, enc_check, expected_check));

    code = {expected_check, data};
    foreach (flips[f]) begin
      code[flips[f]] ^= 1'b1;
      expected_syndrome ^= column[flips[f]];
    end
    position = position_of[expected_syndrome];
    expected_single = (expected_syndrome != 0) && (position >= 0);
    expected_double = (expected_syndrome != 0) && (position < 0);
    if (flips.size() == 1 && !expected_single) fail("reference misses a single flip");
    if (flips.size() == 2 && !expected_double) fail("reference misses a double flip");
    expected_data = code[DATA_W-1:0];
    if (expected_single && position < DATA_W) expected_data[position] ^= 1'b1;

    @(negedge clk);
    dec_data  = code[DATA_W-1:0];
    dec_check = code[CODE_W-1:DATA_W];
    @(posedge clk);
    if (dec_syndrome !== expected_syndrome || dec_single !== expected_single
        || dec_double !== expected_double || dec_corrected !== expected_data)
      mismatch($sformatf(
               "data %h flips %p: syndrome %h single %b double %b data %h, expected %h %b %b %h",
               data,
               flips,
               dec_syndrome,
               dec_single,
               dec_double,
               dec_corrected,
               expected_syndrome,
               expected_single,
               expected_double,
               expected_data
               ));
  endtask

  // STIMULUS
  int clean_words = 2000;
  int single_words = 200;
  int double_exhaustive_words = 4;
  int double_random = 20000;
  int triple_random = 5000;

  initial begin
    int first;
    int second;
    int third;
    logic [DATA_W-1:0] data;
    int no_flips[$];
    string reference_error;

    void'($value$plusargs("CLEAN=%d", clean_words));
    void'($value$plusargs("SINGLE=%d", single_words));
    void'($value$plusargs("DOUBLE=%d", double_random));
    enc_data = '0;
    dec_data = '0;
    dec_check = '0;
    reference_error = build();
    if (reference_error != "") fail(reference_error);

    // Matrix columns, one data bit at a time
    for (int i = 0; i < DATA_W; i++) check_word(DATA_W'(1) << i, no_flips);

    // Clean words
    repeat (clean_words) check_word(random_data(), no_flips);

    // Every single flip
    repeat (single_words) begin
      data = random_data();
      for (int p = 0; p < CODE_W; p++) check_word(data, {p});
    end

    // Every double flip on a few words, then random pairs
    repeat (double_exhaustive_words) begin
      data = random_data();
      for (int p = 0; p < CODE_W; p++)
      for (int q = p + 1; q < CODE_W; q++) check_word(data, {p, q});
    end
    repeat (double_random) begin
      first  = $urandom_range(0, CODE_W - 1);
      second = (first + $urandom_range(1, CODE_W - 1)) % CODE_W;
      check_word(random_data(), {first, second});
    end

    // Triple flips, miscorrected or detected as the table predicts
    repeat (triple_random) begin
      first  = $urandom_range(0, CODE_W - 1);
      second = (first + $urandom_range(1, CODE_W - 1)) % CODE_W;
      do third = $urandom_range(0, CODE_W - 1); while (third == first || third == second);
      check_word(random_data(), {first, second, third});
    end

    $display("secded: %0d words checked, %0d errors", vectors, errors);
    if (errors != 0) fail($sformatf("%0d mismatches", errors));
    passed = 1'b1;
    $finish;
  end

  // The pass line is printed from a final block, after the simulator's own
  // $finish message, so that it is the last line of the log.
  final if (passed) $display("TEST PASSED");

endmodule
