module amo_alu_tb;

  localparam int LINE_W = 512;
  localparam int LATENCY = 1;
  localparam int OPS = 9;
  localparam int MAX_REPORTS = 10;
  localparam string OP_NAME[OPS] = '{
      "swap",
      "add",
      "and",
      "or",
      "xor",
      "min",
      "max",
      "minu",
      "maxu"
  };

  typedef enum int {
    SWAP = 0,
    ADD  = 1,
    AND  = 2,
    OR   = 3,
    XOR  = 4,
    MIN  = 5,
    MAX  = 6,
    MINU = 7,
    MAXU = 8
  } op_e;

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
  logic              pipe_amo_valid;
  logic [       3:0] pipe_amo_op;
  logic              pipe_amo_size;
  logic [       3:0] pipe_amo_index;
  logic [      63:0] pipe_amo_data;
  logic [LINE_W-1:0] pipe_amo_line;
  logic              amo_valid_c1;
  logic [      63:0] amo_old_c1;
  logic [      63:0] amo_word_c1;
  logic [       2:0] amo_word_index_c1;

  cl2_amo_alu dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .pipe_amo_valid   (pipe_amo_valid),
      .pipe_amo_op      (pipe_amo_op),
      .pipe_amo_size    (pipe_amo_size),
      .pipe_amo_index   (pipe_amo_index),
      .pipe_amo_data    (pipe_amo_data),
      .pipe_amo_line    (pipe_amo_line),
      .amo_valid_c1     (amo_valid_c1),
      .amo_old_c1       (amo_old_c1),
      .amo_word_c1      (amo_word_c1),
      .amo_word_index_c1(amo_word_index_c1)
  );

  // REFERENCE
  typedef longint unsigned u64_t;
  typedef int unsigned u32_t;

  typedef struct {
    int              due;
    op_e             op;
    bit              size64;
    int              index;
    longint unsigned operand;
    longint unsigned old_value;
    longint unsigned new_word;
  } result_t;

  function automatic longint unsigned alu64(op_e op, longint a, longint b);
    case (op)
      SWAP: return b;
      ADD: return a + b;
      AND: return a & b;
      OR: return a | b;
      XOR: return a ^ b;
      MIN: return (a < b) ? a : b;
      MAX: return (a > b) ? a : b;
      MINU: return (u64_t'(a) < u64_t'(b)) ? a : b;
      default: return (u64_t'(a) > u64_t'(b)) ? a : b;
    endcase
  endfunction

  function automatic int unsigned alu32(op_e op, int a, int b);
    case (op)
      SWAP: return b;
      ADD: return a + b;
      AND: return a & b;
      OR: return a | b;
      XOR: return a ^ b;
      MIN: return (a < b) ? a : b;
      MAX: return (a > b) ? a : b;
      MINU: return (u32_t'(a) < u32_t'(b)) ? a : b;
      default: return (u32_t'(a) > u32_t'(b)) ? a : b;
    endcase
  endfunction

  function automatic result_t reference(op_e op, bit size64, int index, longint unsigned operand,
                                        logic [LINE_W-1:0] line, int due);
    result_t result;
    longint unsigned word = line[(index/2)*64+:64];
    int unsigned loaded;
    int unsigned stored;
    result.due = due;
    result.op = op;
    result.size64 = size64;
    result.index = index;
    result.operand = operand;
    if (size64) begin
      result.old_value = word;
      result.new_word  = alu64(op, word, operand);
    end else begin
      loaded = (index % 2) ? word[63:32] : word[31:0];
      stored = alu32(op, loaded, operand[31:0]);
      result.old_value = longint'(int'(loaded));
      result.new_word = word;
      if (index % 2) result.new_word[63:32] = stored;
      else result.new_word[31:0] = stored;
    end
    return result;
  endfunction

  // CHECKING
  result_t expected[$];
  int errors = 0;
  int checked = 0;
  int op_count[OPS][2];
  bit passed = 1'b0;

  function automatic void fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1);
  endfunction

  function automatic void check_output();
    bit due = expected.size() != 0 && expected[0].due == cycle;
    result_t want;
    if (expected.size() != 0 && expected[0].due < cycle) fail("expected result lost");
    if (amo_valid_c1 !== due) begin
      errors++;
      if (errors <= MAX_REPORTS)
        $display("ERROR cycle %0d: amo_valid_c1 %b, expected %b", cycle, amo_valid_c1, due);
      if (due) void'(expected.pop_front());
      return;
    end
    if (!due) return;
    want = expected.pop_front();
    checked++;
    op_count[want.op][want.size64]++;
    if (amo_old_c1 !== want.old_value || amo_word_c1 !== want.new_word
        || amo_word_index_c1 !== 3'(want.index / 2)) begin
      errors++;
      if (errors <= MAX_REPORTS)
        $display(
            "ERROR cycle %0d: %s.%s index %0d operand %h: old %h word %h at %0d, expected %h %h at %0d",
            cycle,
            OP_NAME[want.op],
            want.size64 ? "d" : "w",
            want.index,
            want.operand,
            amo_old_c1,
            amo_word_c1,
            amo_word_index_c1,
            want.old_value,
            want.new_word,
            want.index / 2
        );
    end
  endfunction

  // STIMULUS
  localparam longint unsigned CORNER[12] = '{
      64'h0,
      64'h1,
      64'hFFFF_FFFF_FFFF_FFFF,
      64'h7FFF_FFFF_FFFF_FFFF,
      64'h8000_0000_0000_0000,
      64'h0000_0000_7FFF_FFFF,
      64'h0000_0000_8000_0000,
      64'hFFFF_FFFF_8000_0000,
      64'h0000_0000_FFFF_FFFF,
      64'h8000_0000_7FFF_FFFF,
      64'h7FFF_FFFF_8000_0000,
      64'hFFFF_FFFE_0000_0001
  };

  function automatic longint unsigned random_value();
    if ($urandom_range(0, 2) == 0) return CORNER[$urandom_range(0, 11)];
    return {$urandom, $urandom};
  endfunction

  // Drives one operation for this cycle and queues its expected result.
  task automatic issue(bit valid, op_e op, bit size64, int index, longint unsigned operand,
                       longint unsigned old_word);
    logic [LINE_W-1:0] line;
    for (int i = 0; i < LINE_W / 32; i++) line[i*32+:32] = $urandom;
    if (size64) index = index & ~1;
    line[(index/2)*64+:64] = old_word;
    pipe_amo_valid = valid;
    pipe_amo_op = 4'(op);
    pipe_amo_size = size64;
    pipe_amo_index = 4'(index);
    pipe_amo_data = operand;
    pipe_amo_line = line;
    if (valid && rst_n)
      expected.push_back(reference(op, size64, index, operand, line, cycle + LATENCY));
  endtask

  task automatic step(int valid_percent);
    check_output();
    issue(rst_n && $urandom_range(0, 99) < valid_percent, op_e'($urandom_range(0, OPS - 1)),
          1'($urandom_range(0, 1)), $urandom_range(0, 15), random_value(), random_value());
    @(negedge clk);
  endtask

  int operations = 50000;

  initial begin
    void'($value$plusargs("OPERATIONS=%d", operations));
    max_cycles = operations * 2 + OPS * 2 * 12 * 12 * 2 + 1000;
    issue(1'b0, SWAP, 1'b0, 0, 0, 0);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Every corner pair, every operation and size, back to back
    for (int op = 0; op < OPS; op++)
    for (int size = 0; size < 2; size++)
    foreach (CORNER[a])
    foreach (CORNER[b]) begin
      check_output();
      issue(1'b1, op_e'(op), 1'(size), $urandom_range(0, 15), CORNER[b], CORNER[a]);
      @(negedge clk);
    end

    // Random operations with gaps
    repeat (operations) step(70);

    // Reset under traffic, then an operation in the first cycle after release
    repeat (10) step(100);
    rst_n = 1'b0;
    expected.delete();
    #1ns;
    repeat (3) step(0);
    rst_n = 1'b1;
    check_output();
    issue(1'b1, ADD, 1'b0, 3, 64'h1, 64'hFFFF_FFFF_FFFF_FFFF);
    @(negedge clk);
    repeat (LATENCY + 2) step(0);

    $display("amo_alu: %0d results checked, %0d errors", checked, errors);
    if (errors != 0) fail($sformatf("%0d mismatches", errors));
    for (int op = 0; op < OPS; op++)
    for (int size = 0; size < 2; size++)
    if (op_count[op][size] < 200)
      fail($sformatf("only %0d %s.%s results", op_count[op][size], OP_NAME[op], size ? "d" : "w"));
    passed = 1'b1;
    $finish;
  end

  // The pass line is printed from a final block, after the simulator's own
  // $finish message, so that it is the last line of the log.
  final if (passed) $display("TEST PASSED");

endmodule
