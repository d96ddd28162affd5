module rmw_tb;

  localparam int LINE_W = 512;
  localparam int LINE_BYTES = 64;
  localparam int WORDS = 8;
  localparam int LATENCY = 2;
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

  typedef enum logic [1:0] {
    KIND_AMO   = 2'd0,
    KIND_MERGE = 2'd1,
    KIND_SCRUB = 2'd2
  } kind_e;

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

  localparam logic [1:0] OKAY = 2'd0;
  localparam logic [1:0] BUS_ERR = 2'd1;
  localparam logic [1:0] ECC_ERR = 2'd2;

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
  logic              rmw_in_valid;
  logic [       1:0] rmw_in_kind;
  logic [       4:0] rmw_in_mshr;
  logic [LINE_W-1:0] rmw_in_line;
  logic [ WORDS-1:0] rmw_in_uncorr;
  logic [ WORDS-1:0] rmw_in_corr;
  logic [       3:0] rmw_in_amo_op;
  logic              rmw_in_amo_size;
  logic [       5:0] rmw_in_offset;
  logic [      63:0] rmw_in_amo_data;
  logic [LINE_W-1:0] rmw_in_wdata;
  logic [      63:0] rmw_in_wstrb;
  logic              rmw_out_valid;
  logic [       1:0] rmw_out_kind;
  logic [       4:0] rmw_out_mshr;
  logic [LINE_W-1:0] rmw_out_line;
  logic              rmw_out_write;
  logic [       1:0] rmw_out_err;
  logic [      63:0] rmw_out_old;

  cl2_bank_rmw dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .rmw_in_valid   (rmw_in_valid),
      .rmw_in_kind    (rmw_in_kind),
      .rmw_in_mshr    (rmw_in_mshr),
      .rmw_in_line    (rmw_in_line),
      .rmw_in_uncorr  (rmw_in_uncorr),
      .rmw_in_corr    (rmw_in_corr),
      .rmw_in_amo_op  (rmw_in_amo_op),
      .rmw_in_amo_size(rmw_in_amo_size),
      .rmw_in_offset  (rmw_in_offset),
      .rmw_in_amo_data(rmw_in_amo_data),
      .rmw_in_wdata   (rmw_in_wdata),
      .rmw_in_wstrb   (rmw_in_wstrb),
      .rmw_out_valid  (rmw_out_valid),
      .rmw_out_kind   (rmw_out_kind),
      .rmw_out_mshr   (rmw_out_mshr),
      .rmw_out_line   (rmw_out_line),
      .rmw_out_write  (rmw_out_write),
      .rmw_out_err    (rmw_out_err),
      .rmw_out_old    (rmw_out_old)
  );

  // OPERATION
  typedef struct {
    kind_e             kind;
    logic [4:0]        mshr;
    logic [LINE_W-1:0] line;
    logic [WORDS-1:0]  uncorr;
    logic [WORDS-1:0]  corr;
    op_e               op;
    bit                size64;
    int                offset;
    longint unsigned   operand;
    logic [LINE_W-1:0] wdata;
    logic [63:0]       wstrb;
  } operation_t;

  typedef struct {
    int                due;
    operation_t        operation;
    logic [LINE_W-1:0] line;
    bit                write;
    logic [1:0]        err;
    longint unsigned   old_value;
  } result_t;

  // REFERENCE
  // The AMO rules follow the RISC-V A extension. The memory operand is read
  // little-endian from the addressed bytes, a 32-bit operation returns its
  // loaded value sign-extended and stores only its low 32 bits, and the
  // compares of min and max are signed, those of minu and maxu unsigned.
  function automatic longint unsigned amo64(op_e op, longint unsigned memory,
                                            longint unsigned source);
    longint signed_memory = memory;
    longint signed_source = source;
    case (op)
      SWAP: return source;
      ADD: return memory + source;
      AND: return memory & source;
      OR: return memory | source;
      XOR: return memory ^ source;
      MIN: return signed_memory < signed_source ? memory : source;
      MAX: return signed_memory > signed_source ? memory : source;
      MINU: return memory < source ? memory : source;
      default: return memory > source ? memory : source;
    endcase
  endfunction

  function automatic int unsigned amo32(op_e op, int unsigned memory, int unsigned source);
    int signed_memory = memory;
    int signed_source = source;
    case (op)
      SWAP: return source;
      ADD: return memory + source;
      AND: return memory & source;
      OR: return memory | source;
      XOR: return memory ^ source;
      MIN: return signed_memory < signed_source ? memory : source;
      MAX: return signed_memory > signed_source ? memory : source;
      MINU: return memory < source ? memory : source;
      default: return memory > source ? memory : source;
    endcase
  endfunction

  function automatic longint unsigned load_bytes(logic [LINE_W-1:0] line, int offset, int bytes);
    longint unsigned value = 0;
    for (int i = bytes - 1; i >= 0; i--) value = (value << 8) | line[(offset+i)*8+:8];
    return value;
  endfunction

  function automatic logic [LINE_W-1:0] store_bytes(logic [LINE_W-1:0] line, int offset, int bytes,
                                                    longint unsigned value);
    for (int i = 0; i < bytes; i++) line[(offset+i)*8+:8] = 8'(value >> (8 * i));
    return line;
  endfunction

  function automatic result_t reference(operation_t operation, int due);
    result_t result;
    int bytes = operation.size64 ? 8 : 4;
    bit uncorrectable = operation.uncorr != 0;
    longint unsigned loaded;
    result.due = due;
    result.operation = operation;
    result.line = operation.line;
    result.write = 1'b0;
    result.err = OKAY;
    result.old_value = 0;
    case (operation.kind)
      KIND_AMO: begin
        if (operation.offset % bytes != 0) begin
          result.err = BUS_ERR;
        end else if (uncorrectable) begin
          result.err = ECC_ERR;
        end else begin
          result.write = 1'b1;
          loaded = load_bytes(operation.line, operation.offset, bytes);
          if (operation.size64) begin
            result.old_value = loaded;
            result.line = store_bytes(operation.line, operation.offset, 8,
                                      amo64(operation.op, loaded, operation.operand));
          end else begin
            result.old_value = longint'(int'(loaded[31:0]));
            result.line = store_bytes(
                operation.line,
                operation.offset,
                4,
                amo32(
                    operation.op, loaded[31:0], operation.operand[31:0])
            );
          end
        end
      end
      KIND_MERGE: begin
        if (uncorrectable) begin
          result.err = ECC_ERR;
        end else begin
          result.write = 1'b1;
          for (int b = 0; b < LINE_BYTES; b++)
          if (operation.wstrb[b]) result.line[b*8+:8] = operation.wdata[b*8+:8];
        end
      end
      default: begin
        if (uncorrectable) result.err = ECC_ERR;
        else result.write = operation.corr != 0;
      end
    endcase
    return result;
  endfunction

  // CHECKING
  result_t expected[$];
  int errors = 0;
  int checked = 0;
  int amo_done[OPS][2];
  int misaligned_seen[2];
  int ecc_seen[3];
  int merges_written = 0;
  int scrubs_written = 0;
  int scrubs_clean = 0;
  int run_length = 0;
  int longest_run = 0;
  bit passed = 1'b0;

  function automatic void fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1);
  endfunction

  function automatic string describe(operation_t operation);
    if (operation.kind == KIND_AMO)
      return $sformatf(
          "amo%s.%s offset %0d operand %h uncorr %b",
          OP_NAME[operation.op],
          operation.size64 ? "d" : "w",
          operation.offset,
          operation.operand,
          operation.uncorr
      );
    if (operation.kind == KIND_MERGE)
      return $sformatf("merge strobes %h uncorr %b", operation.wstrb, operation.uncorr);
    return $sformatf("scrub corr %b uncorr %b", operation.corr, operation.uncorr);
  endfunction

  function automatic void report(string text);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic void count(result_t want);
    operation_t operation = want.operation;
    if (want.err == ECC_ERR) ecc_seen[operation.kind]++;
    case (operation.kind)
      KIND_AMO: begin
        if (want.err == BUS_ERR) misaligned_seen[operation.size64]++;
        if (want.write) amo_done[operation.op][operation.size64]++;
      end
      KIND_MERGE: if (want.write) merges_written++;
      default: begin
        if (want.write) scrubs_written++;
        else if (want.err == OKAY) scrubs_clean++;
      end
    endcase
  endfunction

  function automatic void check_output();
    bit due = expected.size() != 0 && expected[0].due == cycle;
    result_t want;
    if (expected.size() != 0 && expected[0].due < cycle) fail("expected result lost");
    if (rmw_out_valid !== due) begin
      report($sformatf("rmw_out_valid %b, expected %b", rmw_out_valid, due));
      if (due) void'(expected.pop_front());
      return;
    end
    if (!due) begin
      if (rmw_out_write !== 1'b0) report("rmw_out_write high without a result");
      return;
    end
    want = expected.pop_front();
    checked++;
    count(want);
    if (rmw_out_kind !== want.operation.kind || rmw_out_mshr !== want.operation.mshr)
      report($sformatf(
             "%s: kind %0d mshr %0d, expected %0d %0d",
             describe(
                 want.operation
             ),
             rmw_out_kind,
             rmw_out_mshr,
             want.operation.kind,
             want.operation.mshr
             ));
    if (rmw_out_write !== want.write || rmw_out_err !== want.err)
      report($sformatf(
             "%s: write %b status %0d, expected %b %0d",
             describe(
                 want.operation
             ),
             rmw_out_write,
             rmw_out_err,
             want.write,
             want.err
             ));
    if (rmw_out_old !== want.old_value)
      report($sformatf(
             "%s: old %h, expected %h", describe(want.operation), rmw_out_old, want.old_value));
    if (rmw_out_line !== want.line)
      for (int w = 0; w < WORDS; w++)
      if (rmw_out_line[w*64+:64] !== want.line[w*64+:64])
        report($sformatf(
               "%s: word %0d %h, expected %h",
               describe(
                   want.operation
               ),
               w,
               rmw_out_line[w*64+:64],
               want.line[w*64+:64]
               ));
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

  function automatic logic [LINE_W-1:0] random_line();
    logic [LINE_W-1:0] line;
    for (int i = 0; i < LINE_W / 32; i++) line[i*32+:32] = $urandom;
    return line;
  endfunction

  function automatic logic [63:0] random_strobes();
    int pick = $urandom_range(0, 99);
    logic [63:0] strobes = {$urandom, $urandom};
    if (pick < 10) return '0;
    if (pick < 25) return '1;
    if (pick < 40) return 64'h1 << $urandom_range(0, 63);
    if (pick < 60) return 64'hFF << (8 * $urandom_range(0, 7));
    if (pick < 70) return strobes & {$urandom, $urandom};
    return strobes;
  endfunction

  function automatic logic [WORDS-1:0] random_flags(int percent);
    if ($urandom_range(0, 99) >= percent) return '0;
    if ($urandom_range(0, 1) == 0) return WORDS'(1) << $urandom_range(0, WORDS - 1);
    return WORDS'($urandom_range(1, (1 << WORDS) - 1));
  endfunction

  // An aligned offset for most operations, otherwise one that is not a
  // multiple of the operand size.
  function automatic int random_offset(bit size64, int aligned_percent);
    int bytes = size64 ? 8 : 4;
    int offset;
    if ($urandom_range(0, 99) < aligned_percent)
      return bytes * $urandom_range(0, LINE_BYTES / bytes - 1);
    do offset = $urandom_range(0, LINE_BYTES - 1); while (offset % bytes == 0);
    return offset;
  endfunction

  function automatic operation_t random_operation(int uncorr_percent);
    operation_t operation;
    int pick = $urandom_range(0, 99);
    operation.kind = pick < 50 ? KIND_AMO : pick < 75 ? KIND_MERGE : KIND_SCRUB;
    operation.mshr = 5'($urandom);
    operation.line = random_line();
    operation.uncorr = random_flags(uncorr_percent);
    operation.corr = random_flags(50) & ~operation.uncorr;
    operation.op = op_e'($urandom_range(0, OPS - 1));
    operation.size64 = 1'($urandom_range(0, 1));
    operation.offset = random_offset(operation.size64, 80);
    operation.operand = random_value();
    operation.wdata = random_line();
    operation.wstrb = random_strobes();
    if (operation.kind == KIND_AMO && $urandom_range(0, 1) == 0)
      operation.line = store_bytes(
          operation.line,
          operation.offset & (operation.size64 ? ~7 : ~3),
          operation.size64 ? 8 : 4,
          random_value()
      );
    return operation;
  endfunction

  // Drives one operation, or none, for this cycle and queues its result.
  task automatic drive(bit valid, operation_t operation);
    rmw_in_valid = valid;
    rmw_in_kind = operation.kind;
    rmw_in_mshr = operation.mshr;
    rmw_in_line = operation.line;
    rmw_in_uncorr = operation.uncorr;
    rmw_in_corr = operation.corr;
    rmw_in_amo_op = 4'(operation.op);
    rmw_in_amo_size = operation.size64;
    rmw_in_offset = 6'(operation.offset);
    rmw_in_amo_data = operation.operand;
    rmw_in_wdata = operation.wdata;
    rmw_in_wstrb = operation.wstrb;
    if (valid && rst_n) expected.push_back(reference(operation, cycle + LATENCY));
    if (valid && rst_n) begin
      run_length++;
      if (run_length > longest_run) longest_run = run_length;
    end else begin
      run_length = 0;
    end
  endtask

  task automatic step(int valid_percent, int uncorr_percent);
    check_output();
    drive(rst_n && $urandom_range(0, 99) < valid_percent, random_operation(uncorr_percent));
    @(negedge clk);
  endtask

  int operations = 40000;

  initial begin
    operation_t operation;
    void'($value$plusargs("OPERATIONS=%d", operations));
    max_cycles = operations * 3 + OPS * 2 * 12 * 12 + 1000;
    drive(1'b0, random_operation(0));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Every corner pair for every operation and size, aligned, back to back
    for (int op = 0; op < OPS; op++)
    for (int size = 0; size < 2; size++)
    foreach (CORNER[a])
    foreach (CORNER[b]) begin
      check_output();
      operation = random_operation(0);
      operation.kind = KIND_AMO;
      operation.op = op_e'(op);
      operation.size64 = 1'(size);
      operation.offset = random_offset(operation.size64, 100);
      operation.operand = CORNER[b] ^ (size ? 64'h0 : {$urandom, 32'h0});
      operation.uncorr = '0;
      operation.line = store_bytes(operation.line, operation.offset, size ? 8 : 4, CORNER[a]);
      drive(1'b1, operation);
      @(negedge clk);
    end

    // Random operations back to back, then with gaps
    repeat (operations / 2) step(100, 10);
    repeat (operations / 2) step(60, 10);

    // Reset under traffic, then an operation in the first cycle after release
    repeat (10) step(100, 10);
    rst_n = 1'b0;
    expected.delete();
    #1ns;
    repeat (3) step(0, 0);
    rst_n = 1'b1;
    check_output();
    operation = random_operation(0);
    operation.kind = KIND_AMO;
    operation.op = ADD;
    operation.size64 = 1'b0;
    operation.offset = 12;
    operation.operand = 64'h1;
    operation.line = store_bytes(operation.line, 12, 4, 64'hFFFF_FFFF);
    drive(1'b1, operation);
    @(negedge clk);
    repeat (LATENCY + 2) step(0, 0);

    $display(
        "rmw: %0d results checked, %0d errors, %0d merges and %0d scrubs written, longest run %0d",
        checked, errors, merges_written, scrubs_written, longest_run);
    if (errors != 0) fail($sformatf("%0d mismatches", errors));
    if (expected.size() != 0) fail("results still outstanding at the end");
    for (int op = 0; op < OPS; op++)
    for (int size = 0; size < 2; size++)
    if (amo_done[op][size] < 200)
      fail($sformatf("only %0d amo%s.%s written", amo_done[op][size], OP_NAME[op], size ? "d" : "w"
           ));
    for (int size = 0; size < 2; size++)
    if (misaligned_seen[size] < 200)
      fail($sformatf("only %0d misaligned %0d-bit AMOs", misaligned_seen[size], size ? 64 : 32));
    for (int kind = 0; kind < 3; kind++)
    if (ecc_seen[kind] < 100)
      fail($sformatf("only %0d ECC_ERR results of kind %0d", ecc_seen[kind], kind));
    if (merges_written < 1000) fail("too few merges written");
    if (scrubs_written < 500 || scrubs_clean < 500) fail("too few scrubs with and without a write");
    if (longest_run < 1000) fail("no long run of back-to-back operations");
    passed = 1'b1;
    $finish;
  end

  // The pass line is printed from a final block, after the simulator's own
  // $finish message, so that it is the last line of the log.
  final if (passed) $display("TEST PASSED");

endmodule
