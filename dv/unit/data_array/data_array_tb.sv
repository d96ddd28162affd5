module data_array_tb #(
    parameter int SETS    = 8,
    parameter int HAS_ECC = 1
);

  import secded_ref_pkg::*;

  localparam int WAYS = 16;
  localparam int WAY_W = 4;
  localparam int SET_W = $clog2(SETS);
  localparam int LINE_W = 512;
  localparam int WORDS = LINE_W / DATA_W;
  localparam int ROWS = SETS * WAYS;
  localparam int SUBBANK_WAYS = 4;
  localparam int READ_LATENCY = 4;
  localparam int MAX_REPORTS = 10;

  // CLOCK, RESET AND WATCHDOG
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   max_cycles;

  always #5ns clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) fail($sformatf("watchdog expired after %0d cycles", cycle));
  end

  // DUT
  logic              pipe_dcmd_valid;
  logic              pipe_dcmd_write;
  logic [ SET_W-1:0] pipe_dcmd_set;
  logic [ WAY_W-1:0] pipe_dcmd_way;
  logic [LINE_W-1:0] pipe_dat_wdata;
  logic [ WORDS-1:0] vic_take_poison;
  logic              dat_rd_valid;
  logic [LINE_W-1:0] dat_rd_line;
  logic              dat_rd_corrected;
  logic              dat_rd_uncorrectable;
  logic [       7:0] dat_rd_syndrome;
  logic [ WORDS-1:0] dat_rd_corr_word;
  logic [ WORDS-1:0] dat_rd_uncorr_word;

  cl2_data_array #(
      .SETS   (SETS),
      .HAS_ECC(HAS_ECC)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pipe_dcmd_valid     (pipe_dcmd_valid),
      .pipe_dcmd_write     (pipe_dcmd_write),
      .pipe_dcmd_set       (pipe_dcmd_set),
      .pipe_dcmd_way       (pipe_dcmd_way),
      .pipe_dat_wdata      (pipe_dat_wdata),
      .vic_take_poison     (vic_take_poison),
      .dat_rd_valid        (dat_rd_valid),
      .dat_rd_line         (dat_rd_line),
      .dat_rd_corrected    (dat_rd_corrected),
      .dat_rd_uncorrectable(dat_rd_uncorrectable),
      .dat_rd_syndrome     (dat_rd_syndrome),
      .dat_rd_corr_word    (dat_rd_corr_word),
      .dat_rd_uncorr_word  (dat_rd_uncorr_word)
  );

  // ERROR INJECTION HOOK
  // Bits are flipped directly in the behavioural RAM model through the
  // hierarchical path dut.g_subbank[k].u_ram.mem. Table row set*16+way lives
  // in sub-bank way/4 at RAM row set*4+way%4. Within a RAM row, data bit b
  // of word w is bit 64w+b and check bit r of word w is bit 512+8w+r.
  // Flips are made between clock edges, so an access sampled at the next
  // edge sees them.
  task automatic flip_stored_bit(int row, int bit_index);
    int subbank = (row % WAYS) / SUBBANK_WAYS;
    int ram_row = (row / WAYS) * SUBBANK_WAYS + (row % SUBBANK_WAYS);
    case (subbank)
      0: dut.g_subbank[0].u_ram.mem[ram_row][bit_index] ^= 1'b1;
      1: dut.g_subbank[1].u_ram.mem[ram_row][bit_index] ^= 1'b1;
      2: dut.g_subbank[2].u_ram.mem[ram_row][bit_index] ^= 1'b1;
      default: dut.g_subbank[3].u_ram.mem[ram_row][bit_index] ^= 1'b1;
    endcase
  endtask

  // MODEL
  // The model line of each row plus the flips injected since it was written.
  logic [LINE_W-1:0] model_line[ROWS];
  logic [LINE_W-1:0] model_data_flip[ROWS];
  logic [WORDS*CHECK_W-1:0] model_check_flip[ROWS];
  logic [WORDS-1:0] model_poison[ROWS];
  bit written[ROWS];

  typedef struct {
    int                due;
    int                row;
    logic [LINE_W-1:0] line;
    bit                corrected;
    bit                uncorrectable;
    logic [7:0]        syndrome;
    logic [WORDS-1:0]  corr_word;
    logic [WORDS-1:0]  uncorr_word;
  } result_t;

  result_t expected[$];
  int flipped_reads = 0;

  // Code position p of a word is data bit p below 64 and check bit p-64 above.
  task automatic inject(int row, int word, int positions[$]);
    foreach (positions[i]) begin
      int p = positions[i];
      if (p < DATA_W) begin
        flip_stored_bit(row, word * DATA_W + p);
        model_data_flip[row][word*DATA_W+p] ^= 1'b1;
      end else begin
        flip_stored_bit(row, LINE_W + word * CHECK_W + p - DATA_W);
        model_check_flip[row][word*CHECK_W+p-DATA_W] ^= 1'b1;
      end
    end
  endtask

  function automatic result_t expected_read(int row, int due);
    result_t result;
    result.due = due;
    result.row = row;
    result.corrected = 1'b0;
    result.uncorrectable = 1'b0;
    result.syndrome = '0;
    result.corr_word = '0;
    result.uncorr_word = '0;
    result.line = model_line[row] ^ model_data_flip[row];
    if (model_data_flip[row] != 0 || model_check_flip[row] != 0) flipped_reads++;
    if (HAS_ECC != 0) begin
      for (int w = 0; w < WORDS; w++) begin
        logic [DATA_W-1:0] data = model_line[row][w*DATA_W+:DATA_W];
        logic [CHECK_W-1:0] check = check_of(data) ^ model_check_flip[row][w*CHECK_W+:CHECK_W];
        decode_t word;
        // a poisoned word is stored with check bits 0 and 1 inverted
        if (model_poison[row][w]) check ^= 8'h03;
        word = decode(data ^ model_data_flip[row][w*DATA_W+:DATA_W], check);
        result.line[w*DATA_W+:DATA_W] = word.data;
        if ((word.single || word.double) && !result.corrected && !result.uncorrectable)
          result.syndrome = word.syndrome;
        result.corrected |= word.single;
        result.uncorrectable |= word.double;
        result.corr_word[w] = word.single;
        result.uncorr_word[w] = word.double;
      end
    end
    return result;
  endfunction

  // CHECKING
  int errors = 0;
  int reads_checked = 0;
  int corrected_seen = 0;
  int uncorrectable_seen = 0;
  bit passed = 1'b0;

  function automatic void fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1);
  endfunction

  function automatic void mismatch(string what);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  function automatic void check_output();
    bit due = expected.size() != 0 && expected[0].due == cycle;
    result_t want;
    if (expected.size() != 0 && expected[0].due < cycle)
      fail($sformatf("expected result for row %0d lost", expected[0].row));
    if (dat_rd_valid !== due) begin
      mismatch($sformatf("dat_rd_valid %b, expected %b", dat_rd_valid, due));
      if (due) void'(expected.pop_front());
      return;
    end
    if (!due) begin
      if (dat_rd_corrected !== 1'b0 || dat_rd_uncorrectable !== 1'b0 || dat_rd_syndrome !== '0 ||
          dat_rd_corr_word !== '0 || dat_rd_uncorr_word !== '0)
        mismatch("error flags without a read result");
      return;
    end
    want = expected.pop_front();
    reads_checked++;
    if (dat_rd_line !== want.line)
      mismatch($sformatf("row %0d line\n  got  %h\n  want %h", want.row, dat_rd_line, want.line));
    if (dat_rd_corrected !== want.corrected || dat_rd_uncorrectable !== want.uncorrectable
        || dat_rd_syndrome !== want.syndrome)
      mismatch($sformatf(
               "row %0d flags %b %b syndrome %h, expected %b %b %h",
               want.row,
               dat_rd_corrected,
               dat_rd_uncorrectable,
               dat_rd_syndrome,
               want.corrected,
               want.uncorrectable,
               want.syndrome
               ));
    if (dat_rd_corr_word !== want.corr_word || dat_rd_uncorr_word !== want.uncorr_word)
      mismatch($sformatf("row %0d word flags %b %b, expected %b %b", want.row, dat_rd_corr_word,
                         dat_rd_uncorr_word, want.corr_word, want.uncorr_word));
    if (want.corrected) corrected_seen++;
    if (want.uncorrectable) uncorrectable_seen++;
  endfunction

  // STIMULUS
  bit last_valid = 1'b0;
  bit last_write;
  int last_row;
  logic [LINE_W-1:0] last_wdata;
  logic [WORDS-1:0] last_poison;
  int poisoned_writes = 0;
  int recent[4];
  int written_rows[$];

  function automatic logic [LINE_W-1:0] random_line();
    logic [LINE_W-1:0] line;
    for (int i = 0; i < LINE_W / 32; i++) line[i*32+:32] = $urandom;
    return line;
  endfunction

  function automatic int pick_row(bit must_be_written);
    int row;
    if ($urandom_range(0, 1) == 0) row = recent[$urandom_range(0, 3)];
    else row = $urandom_range(0, ROWS - 1);
    if (must_be_written && !written[row])
      row = written_rows[$urandom_range(0, written_rows.size()-1)];
    return row;
  endfunction

  // Applies the access of the command issued in the previous cycle, which
  // takes place at the coming clock edge.
  function automatic void apply_last_command();
    if (!last_valid) return;
    if (last_write) begin
      model_line[last_row] = last_wdata;
      model_data_flip[last_row] = '0;
      model_check_flip[last_row] = '0;
      model_poison[last_row] = last_poison;
      if (last_poison != 0) poisoned_writes++;
      if (!written[last_row]) written_rows.push_back(last_row);
      written[last_row] = 1'b1;
    end else if (rst_n) begin
      expected.push_back(expected_read(last_row, cycle - 1 + READ_LATENCY));
    end
  endfunction

  // The command goes out a cycle ahead of its access, and its write data
  // goes out in the access cycle.
  bit ahead_valid = 1'b0;
  bit ahead_write;
  int ahead_row;
  logic [LINE_W-1:0] ahead_wdata;
  logic [WORDS-1:0] ahead_poison = '0;

  // One write in ten poisons one or two of its words.
  function automatic logic [WORDS-1:0] random_poison(bit write);
    logic [WORDS-1:0] poison = '0;
    if (!write || $urandom_range(0, 9) != 0) return poison;
    poison[$urandom_range(0, WORDS - 1)] = 1'b1;
    if ($urandom_range(0, 1) == 0) poison[$urandom_range(0, WORDS - 1)] = 1'b1;
    return poison;
  endfunction

  task automatic drive(bit valid, bit write, int row);
    last_valid      = ahead_valid;
    last_write      = ahead_write;
    last_row        = ahead_row;
    last_wdata      = ahead_wdata;
    last_poison     = ahead_poison;
    pipe_dat_wdata  = ahead_wdata;
    vic_take_poison = ahead_poison;
    pipe_dcmd_valid = valid;
    pipe_dcmd_write = write;
    pipe_dcmd_set   = SET_W'(row / WAYS);
    pipe_dcmd_way   = WAY_W'(row % WAYS);
    ahead_valid     = valid;
    ahead_write     = write;
    ahead_row       = row;
    ahead_wdata     = random_line();
    ahead_poison    = random_poison(valid && write);
    if (valid) begin
      recent[$urandom_range(0, 3)] = row;
    end
  endtask

  // Injects one to three flips into one word of a written row, sometimes
  // into two words at once.
  task automatic maybe_inject(int percent);
    int row;
    int word;
    int flips;
    int positions[$];
    int limit = (HAS_ECC != 0) ? CODE_W : DATA_W;
    if (written_rows.size() == 0 || $urandom_range(0, 99) >= percent) return;
    row = pick_row(1'b1);
    repeat ($urandom_range(
        0, 3
    ) == 0 ? 2 : 1) begin
      word  = $urandom_range(0, WORDS - 1);
      flips = $urandom_range(0, 9) < 6 ? 1 : 2;
      positions.delete();
      positions.push_back($urandom_range(0, limit - 1));
      if (flips == 2) positions.push_back((positions[0] + $urandom_range(1, limit - 1)) % limit);
      inject(row, word, positions);
    end
  endtask

  // One cycle of traffic, entered at the falling edge.
  task automatic step(int valid_percent, int write_percent, int inject_percent);
    bit valid;
    bit write;
    check_output();
    maybe_inject(inject_percent);
    apply_last_command();
    valid = rst_n && $urandom_range(0, 99) < valid_percent;
    write = written_rows.size() == 0 || $urandom_range(0, 99) < write_percent;
    drive(valid, write, pick_row(!write));
    @(negedge clk);
  endtask

  int commands = 20000;

  initial begin
    string reference_error;

    void'($value$plusargs("COMMANDS=%d", commands));
    max_cycles = commands * 3 + ROWS * 2 + 1000;
    reference_error = build();
    if (reference_error != "") fail(reference_error);
    foreach (recent[i]) recent[i] = 0;
    drive(1'b0, 1'b0, 0);
    drive(1'b0, 1'b0, 0);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Fill every row, reads of written rows mixed in
    for (int row = 0; row < ROWS; row++) begin
      check_output();
      apply_last_command();
      drive(1'b1, 1'b1, row);
      @(negedge clk);
      if ($urandom_range(0, 2) == 0) step(100, 0, 0);
    end

    // Random traffic with error injection
    repeat (commands) step(85, 40, 4);

    // Reset under traffic, then a read in the first cycle after release
    repeat (20) step(100, 30, 0);
    rst_n = 1'b0;
    expected.delete();
    // the command still ahead of its access is dropped by the reset
    ahead_valid = 1'b0;
    #1ns;
    repeat (3) step(0, 0, 0);
    rst_n = 1'b1;
    check_output();
    apply_last_command();
    drive(1'b1, 1'b0, pick_row(1'b1));
    @(negedge clk);

    // Back-to-back traffic on a few rows
    repeat (commands / 4) step(100, 50, 2);

    // Drain
    repeat (READ_LATENCY + 3) step(0, 0, 0);

    $display(
        "data_array: %0d reads checked, %0d with injected flips, %0d poisoned writes, %0d corrected, %0d uncorrectable, %0d errors",
        reads_checked, flipped_reads, poisoned_writes, corrected_seen, uncorrectable_seen, errors);
    if (errors != 0) fail($sformatf("%0d mismatches", errors));
    if (reads_checked < commands / 2) fail("too few reads checked");
    if (flipped_reads < 50) fail("too few reads of rows with injected flips");
    if (HAS_ECC != 0 && (corrected_seen < 20 || uncorrectable_seen < 20))
      fail("too few error reads");
    if (poisoned_writes < 50) fail("too few poisoned writes");
    passed = 1'b1;
    $finish;
  end

  // The pass line is printed from a final block, after the simulator's own
  // $finish message, so that it is the last line of the log.
  final if (passed) $display("TEST PASSED");

endmodule
