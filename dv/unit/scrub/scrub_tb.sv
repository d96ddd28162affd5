module scrub_tb #(
    parameter int SETS = 8
);

  localparam int SET_W = $clog2(SETS);
  localparam int WAYS = 16;
  localparam int ROWS = SETS * WAYS;
  localparam int INTERVAL_W = 12;
  localparam int PASS_W = 16;
  localparam logic [2:0] SCRUB_WAY = 3'd4;
  localparam int MAX_REPORTS = 10;

  // CLOCK, RESET AND WATCHDOG
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   max_cycles = 2_000_000;

  always #5ns clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) fail($sformatf("watchdog expired after %0d cycles", cycle));
  end

  // DUT
  logic                  bank_init_done;
  logic [INTERVAL_W-1:0] ctl_scrub_interval;
  logic                  seq_req_valid;
  logic [           2:0] seq_req_op;
  logic [          37:0] seq_req_line;
  logic [     SET_W-1:0] seq_req_set;
  logic [           3:0] seq_req_way;
  logic                  scr_seq_take;
  logic                  mnt_req_valid;
  logic [           2:0] mnt_req_op;
  logic [          37:0] mnt_req_line;
  logic [     SET_W-1:0] mnt_req_set;
  logic [           3:0] mnt_req_way;
  logic                  bank_mnt_take;
  logic [    PASS_W-1:0] scr_pass_count;
  logic                  take_roll;
  logic                  take_ok_q;

  // Like the bank arbiter, an offer is taken at the earliest in the cycle
  // after it appears, and never right after a take.
  assign bank_mnt_take = take_ok_q && take_roll;

  always @(posedge clk) take_ok_q <= rst_n && mnt_req_valid && !bank_mnt_take;

  cl2_scrub #(
      .SETS      (SETS),
      .INTERVAL_W(INTERVAL_W),
      .PASS_W    (PASS_W)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .bank_init_done    (bank_init_done),
      .ctl_scrub_interval(ctl_scrub_interval),
      .seq_req_valid     (seq_req_valid),
      .seq_req_op        (seq_req_op),
      .seq_req_line      (seq_req_line),
      .seq_req_set       (seq_req_set),
      .seq_req_way       (seq_req_way),
      .scr_seq_take      (scr_seq_take),
      .mnt_req_valid     (mnt_req_valid),
      .mnt_req_op        (mnt_req_op),
      .mnt_req_line      (mnt_req_line),
      .mnt_req_set       (mnt_req_set),
      .mnt_req_way       (mnt_req_way),
      .bank_mnt_take     (bank_mnt_take),
      .scr_pass_count    (scr_pass_count)
  );

  // ENVIRONMENT KNOBS
  int take_percent = 100;
  int seq_percent = 0;
  bit exact = 1'b1;  // every offer must come exactly one interval after the last take
  bit quiet = 1'b0;  // no new scrub offer may appear
  bit interval_checked = 1'b1;
  int errors = 0;
  bit passed = 1'b0;

  function automatic void fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1);
  endfunction

  function automatic void report(string text);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // SEQUENCER AND BANK MODELS
  int seq_taken = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_req_valid <= 1'b0;
      take_roll     <= 1'b0;
    end else begin
      if (!seq_req_valid || scr_seq_take) begin
        seq_req_valid <= $urandom_range(0, 99) < seq_percent;
        seq_req_op    <= 3'($urandom_range(0, 3));
        seq_req_line  <= {$urandom, $urandom};
        seq_req_set   <= SET_W'($urandom);
        seq_req_way   <= 4'($urandom);
      end
      take_roll <= $urandom_range(0, 99) < take_percent;
    end
  end

  // SCOREBOARD
  int next_row = 0;
  int visits[ROWS];
  int passes_checked = 0;
  int scrub_takes = 0;
  int stalled_cycles = 0;
  int waited_behind_sequencer = 0;
  int last_event = 0;
  bit init_seen = 1'b0;
  bit scrub_pending = 1'b0;
  bit pass_due = 1'b0;
  logic [PASS_W-1:0] pass_count_seen = '0;

  wire scrub_offered = mnt_req_valid && mnt_req_op == SCRUB_WAY;

  always @(posedge clk) begin
    if (!rst_n) begin
      next_row = 0;
      foreach (visits[i]) visits[i] = 0;
      init_seen = 1'b0;
      scrub_pending = 1'b0;
      pass_due = 1'b0;
      pass_count_seen = '0;
    end else begin
      if (bank_init_done && !init_seen) begin
        init_seen  = 1'b1;
        last_event = cycle;
      end

      // Pass counter, one step after the take of the last row
      if (scr_pass_count !== (pass_due ? pass_count_seen + 1'b1 : pass_count_seen))
        report($sformatf(
               "pass counter %0d, expected %0d",
               scr_pass_count,
               pass_due ? pass_count_seen + 1'b1 : pass_count_seen
               ));
      pass_count_seen = scr_pass_count;
      pass_due = 1'b0;

      // New offer against the interval
      if (scrub_offered && !scrub_pending) begin
        if (quiet) report("scrub offered while scrubbing is off");
        if (interval_checked && cycle - last_event < ctl_scrub_interval)
          report($sformatf(
                 "scrub offered %0d cycles after the last take, interval %0d",
                 cycle - last_event,
                 ctl_scrub_interval
                 ));
        if (interval_checked && exact && cycle - last_event != ctl_scrub_interval)
          report($sformatf(
                 "scrub offered %0d cycles after the last take, expected exactly %0d",
                 cycle - last_event,
                 ctl_scrub_interval
                 ));
      end
      if (dut.want && !scrub_offered) waited_behind_sequencer++;
      if (scrub_offered && !bank_mnt_take) stalled_cycles++;

      // Walk order
      if (scrub_offered && bank_mnt_take) begin
        if ({mnt_req_set, mnt_req_way} !== (SET_W + 4)'(next_row))
          report($sformatf(
                 "scrub of set %0d way %0d, expected row %0d", mnt_req_set, mnt_req_way, next_row));
        visits[{mnt_req_set, mnt_req_way}]++;
        next_row   = (next_row + 1) % ROWS;
        last_event = cycle;
        scrub_takes++;
      end
      scrub_pending = scrub_offered && !bank_mnt_take;

      if (scrub_offered && bank_mnt_take && next_row == 0) begin
        pass_due = 1'b1;
        foreach (visits[i])
        if (visits[i] != 1)
          report($sformatf("row %0d scrubbed %0d times in one pass", i, visits[i]));
        foreach (visits[i]) visits[i] = 0;
        passes_checked++;
      end
      if (scr_seq_take) seq_taken++;
    end
  end

  // PHASES
  task automatic settle(int interval, int takes);
    int start = scrub_takes;
    ctl_scrub_interval = INTERVAL_W'(interval);
    while (scrub_takes < start + takes) @(negedge clk);
  endtask

  task automatic reset_and_init(int delay, int interval);
    rst_n = 1'b0;
    bank_init_done = 1'b0;
    ctl_scrub_interval = INTERVAL_W'(interval);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (delay) begin
      if (mnt_req_valid) report("scrub offered before initialization finished");
      @(negedge clk);
    end
    bank_init_done = 1'b1;
  endtask

  initial begin
    int passes_before;
    ctl_scrub_interval = '0;
    seq_req_op = '0;
    seq_req_line = '0;
    seq_req_set = '0;
    seq_req_way = '0;

    // Waits for initialization, then offers exactly one interval apart
    reset_and_init(37, 5);
    settle(5, 200);

    // Every cycle, two full passes
    interval_checked = 1'b0;
    settle(1, 1);
    interval_checked = 1'b1;
    passes_before = passes_checked;
    settle(1, 2 * ROWS);
    if (passes_checked - passes_before < 2) report("interval 1 did not complete two passes");

    // Random takes, sequencer traffic and intervals, at least three passes
    exact = 1'b0;
    take_percent = 30;
    seq_percent = 40;
    passes_before = passes_checked;
    while (passes_checked - passes_before < 3) begin
      interval_checked = 1'b0;
      settle($urandom_range(1, 7), 1);
      interval_checked = 1'b1;
      settle(ctl_scrub_interval, $urandom_range(20, 200));
    end

    // Scrubbing off while the sequencer keeps using the port
    ctl_scrub_interval = '0;
    seq_percent = 0;
    take_percent = 100;
    repeat (10) @(negedge clk);
    quiet = 1'b1;
    seq_percent = 40;
    take_percent = 50;
    seq_taken = 0;
    repeat (3000) @(negedge clk);
    if (seq_taken < 500)
      report($sformatf("only %0d sequencer operations with scrubbing off", seq_taken));
    quiet = 1'b0;

    // A long interval, exact again on an idle port
    seq_percent = 0;
    take_percent = 100;
    repeat (4) @(negedge clk);
    interval_checked = 1'b0;
    settle(300, 1);
    interval_checked = 1'b1;
    exact = 1'b1;
    settle(300, 5);

    // Reset in the middle of a pass restarts the walk at row 0, and the
    // shortest interval still waits for initialization
    reset_and_init(11, 3);
    settle(3, 50);
    reset_and_init(19, 1);
    settle(1, 50);

    $display(
        "scrub: %0d takes, %0d passes checked, %0d stalled cycles, %0d cycles behind the sequencer, %0d errors",
        scrub_takes, passes_checked, stalled_cycles, waited_behind_sequencer, errors);
    if (errors != 0) fail($sformatf("%0d errors", errors));
    if (passes_checked < 5) fail("fewer than five passes checked");
    if (stalled_cycles < 200) fail("too few stalled offers");
    if (waited_behind_sequencer < 200) fail("too few cycles of scrub waiting behind the sequencer");
    passed = 1'b1;
    $finish;
  end

  // The pass line is printed from a final block, after the simulator's own
  // $finish message, so that it is the last line of the log.
  final if (passed) $display("TEST PASSED");

endmodule
