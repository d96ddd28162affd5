// Unit testbench for the stride and stream prefetcher.
module tb_prefetch;

  import pf_tb_pkg::*;

  parameter int BANKS = 4;
  parameter int SETS = 16;

  localparam int LA_W = 38;
  localparam int PA_W = 44;
  localparam int SLOTS = 4;  // miss plan slots per cycle, one per possible bank
  localparam int QUIET = 64;  // idle cycles that end a drain
  localparam longint DRAIN_LIMIT = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic ctl_init_done;
  logic [7:0] ctl_pf_enable;
  logic [23:0] ctl_pf_degree;
  logic [31:0] ctl_pf_distance;
  logic [5:0] ctl_pf_threshold;
  logic [BANKS-1:0] bank_miss_valid;
  logic [BANKS*3-1:0] bank_miss_core;
  logic [BANKS*LA_W-1:0] bank_miss_line;
  logic [BANKS*6-1:0] bank_mshr_used;
  logic [BANKS-1:0] pf_req_valid;
  logic [BANKS*3-1:0] pf_req_opcode;
  logic [BANKS*PA_W-1:0] pf_req_addr;
  logic [BANKS*3-1:0] pf_req_core;
  logic [BANKS-1:0] xbar_pf_grant;

  cl2_prefetch #(
      .BANKS(BANKS),
      .SETS (SETS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl_init_done   (ctl_init_done),
      .ctl_pf_enable   (ctl_pf_enable),
      .ctl_pf_degree   (ctl_pf_degree),
      .ctl_pf_distance (ctl_pf_distance),
      .ctl_pf_threshold(ctl_pf_threshold),
      .bank_miss_valid (bank_miss_valid),
      .bank_miss_core  (bank_miss_core),
      .bank_miss_line  (bank_miss_line),
      .bank_mshr_used  (bank_mshr_used),
      .pf_req_valid    (pf_req_valid),
      .pf_req_opcode   (pf_req_opcode),
      .pf_req_addr     (pf_req_addr),
      .pf_req_core     (pf_req_core),
      .xbar_pf_grant   (xbar_pf_grant)
  );

  always #5 clk = ~clk;

  // ENVIRONMENT
  pf_geom geom;
  pf_core_ref model[NCORE];
  pf_scoreboard sb;
  line_t history[NCORE][$];  // every line the model requested, for directed checks
  string test;
  longint cycle;
  int errors;
  bit passed;
  bit trace_on = $test$plusargs("trace");

  // miss plan, keyed by cycle * SLOTS + bank
  int plan_core[longint];
  line_t plan_line[longint];

  // misses driven in the last cycle, trained at the next edge
  line_t driven[NCORE][$];
  bit init_at_drive;

  // crossbar and bank behaviour
  int grant_pct = 100;
  int hold_bank = -1;
  int mshr_mode = 0;  // 0 idle, 1 random walk, 2 fixed value
  int mshr_fixed = 0;
  int mshr_walk[];
  bit [BANKS-1:0] allow;

  // statistics
  int full_cycles;  // cycles in which every bank reported a miss
  int throttled_cycles;

  task automatic fail(input string text);
    $display("TEST FAILED: %s (cycle %0d)", text, cycle);
    errors++;
    $fatal(1, "prefetch check failed");
  endtask

  // MISS PLAN
  // A miss is reported by the bank of its line, one per bank and cycle,
  // so it moves to the next cycle with a free slot.
  function automatic longint plan(longint at, int core, line_t line);
    int bank = geom.bank_of(line);
    longint c = at;
    while (plan_line.exists(c * SLOTS + bank)) c++;
    plan_core[c*SLOTS+bank] = core;
    plan_line[c*SLOTS+bank] = line;
    return c;
  endfunction

  // Misses at start + i * stride, one every gap cycles from now + delay.
  function automatic longint plan_run(int core, line_t start, int stride, int n, int gap,
                                      int delay = 1);
    longint at = cycle + delay;
    for (int i = 0; i < n; i++) begin
      at = plan(at, core, line_t'(longint'(start) + longint'(i) * stride)) + gap;
    end
    return at;
  endfunction

  // DRIVER
  always @(negedge clk) begin : driver
    line_t none[$];
    line_t line;
    longint k;
    int reported;

    cycle++;

    // Misses of the last cycle reach the training queues at this edge.
    for (int c = 0; c < NCORE; c++) begin
      if (!rst_n || !ctl_init_done || !ctl_pf_enable[c]) begin
        model[c].clear();
      end else begin
        if (init_at_drive) model[c].cycle(driven[c]);
        else model[c].cycle(none);
      end
      driven[c].delete();
      while (model[c].lines.size() != 0) begin
        line = model[c].lines.pop_front();
        sb.add(c, line);
        history[c].push_back(line);
      end
    end
    if (!rst_n) sb.reset();

    // This cycle's misses.
    reported = 0;
    for (int b = 0; b < BANKS; b++) begin
      k = cycle * SLOTS + b;
      bank_miss_valid[b] = 1'b0;
      bank_miss_core[b*3+:3] = 3'($urandom);
      bank_miss_line[b*LA_W+:LA_W] = {$urandom, $urandom};
      if (plan_line.exists(k)) begin
        bank_miss_valid[b] = 1'b1;
        bank_miss_core[b*3+:3] = 3'(plan_core[k]);
        bank_miss_line[b*LA_W+:LA_W] = plan_line[k][LA_W-1:0];
        driven[plan_core[k]].push_back(plan_line[k]);
        plan_core.delete(k);
        plan_line.delete(k);
        reported++;
      end
    end
    if (reported == BANKS && BANKS == 4) full_cycles++;
    init_at_drive = rst_n && ctl_init_done;

    // Grant permission and MSHR counts.
    for (int b = 0; b < BANKS; b++) begin
      allow[b] = (b != hold_bank) && ($urandom_range(99) < grant_pct);
      case (mshr_mode)
        1: begin
          mshr_walk[b] += $urandom_range(2) - 1;
          if (mshr_walk[b] < 0) mshr_walk[b] = 0;
          if (mshr_walk[b] > 32) mshr_walk[b] = 32;
          bank_mshr_used[b*6+:6] = 6'(mshr_walk[b]);
        end
        2: bank_mshr_used[b*6+:6] = 6'(mshr_fixed);
        default: bank_mshr_used[b*6+:6] = 6'($urandom_range(1));
      endcase
    end
  end

  // CROSSBAR
  // The grant is registered from the offered head, as the request arbiter
  // does, and a source is never granted in two cycles running.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xbar_pf_grant <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        xbar_pf_grant[b] <= pf_req_valid[b] && !xbar_pf_grant[b] && allow[b];
      end
    end
  end

  // MONITOR
  // A head may be offered only when the MSHR count of the cycle before was
  // below the threshold.
  logic [BANKS-1:0] room_before;

  always @(posedge clk) begin : monitor
    for (int b = 0; b < BANKS; b++) begin
      if (pf_req_valid[b]) begin
        if (!rst_n) fail($sformatf("bank %0d offered in reset", b));
        if (!ctl_init_done) fail($sformatf("bank %0d offered before init done", b));
        if (!room_before[b]) fail($sformatf("bank %0d offered after a count at the threshold", b));
      end else if (rst_n && dut.iss_queued[b]) begin
        throttled_cycles++;
      end
      room_before[b] <= rst_n && bank_mshr_used[b*6+:6] < ctl_pf_threshold;
    end
  end

  // TRACE
  always @(posedge clk) begin : trace
    if (trace_on) begin
      for (int b = 0; b < BANKS; b++) begin
        if (bank_miss_valid[b])
          $display(
              "%0d miss bank %0d core %0d %h",
              cycle,
              b,
              bank_miss_core[b*3+:3],
              bank_miss_line[b*LA_W+:LA_W]
          );
        if (xbar_pf_grant[b])
          $display(
              "%0d grant bank %0d core %0d %h",
              cycle,
              b,
              pf_req_core[b*3+:3],
              pf_req_addr[b*PA_W+6+:LA_W]
          );
      end
      for (int c = 0; c < NCORE; c++) begin
        if (dut.gen_take[c]) $display("%0d take core %0d %h", cycle, c, dut.gen_line[c*LA_W+:LA_W]);
      end
      if (!rst_n) $display("%0d reset", cycle);
    end
  end

  // GENERATOR AND ISSUE WATCH
  // Lines leaving each core's generator, jobs it drops, and what each bank
  // does with the lines it picks, against the scoreboard.
  for (genvar gc = 0; gc < NCORE; gc++) begin : g_watch_core
    // Lines of the candidate's page still to be sent by the two jobs, after
    // this cycle's take.
    function automatic int held_lines();
      int n = 0;
      for (int j = 0; j < 2; j++) begin
        int step = int'($signed(dut.g_core[gc].u_gen.job_step[j*7+:7]));
        int offset = int'(dut.g_core[gc].u_gen.job_off[j*6+:6]);
        int count = int'(dut.g_core[gc].u_gen.job_count[j*5+:5]);
        if (j == 0 && dut.gen_take[gc]) begin
          offset += step;
          count--;
        end
        if (dut.g_core[gc].u_gen.job_valid[j]
            && dut.g_core[gc].u_gen.job_page[j*32+:32] == dut.g_core[gc].u_gen.cand_page_t6)
          n += pf_scoreboard::in_page(offset, step, count);
      end
      return n;
    endfunction

    always @(posedge clk) begin
      if (rst_n) begin
        if (dut.gen_take[gc]) sb.take(gc, line_t'(dut.gen_line[gc*LA_W+:LA_W]));
        if (dut.g_core[gc].u_gen.push && dut.g_core[gc].u_gen.alive0
            && dut.g_core[gc].u_gen.alive1) begin
          sb.drop_job(gc, line_t'(dut.g_core[gc].u_gen.cand_page_t6),
                      int'(dut.g_core[gc].u_gen.cand_start_t6), int'($signed(
                      dut.g_core[gc].u_gen.cand_step_t6)),
                      int'(dut.g_core[gc].u_gen.cand_count_t6), held_lines());
        end
        if (!(ctl_init_done && ctl_pf_enable[gc])) sb.core_off(gc);
        if (sb.errors != 0) fail(sb.first_error);
      end
    end
  end

  for (genvar gb = 0; gb < BANKS; gb++) begin : g_watch_bank
    always @(posedge clk) begin
      if (rst_n) begin
        if (dut.g_bank[gb].u_issue.pick_valid_i1) begin
          sb.issue(gb, int'(dut.g_bank[gb].u_issue.pick_core_i1),
                   line_t'(dut.g_bank[gb].u_issue.pick_line_i1), dut.g_bank[gb].u_issue.filt_hit_i1,
                   !dut.g_bank[gb].u_issue.queue_ready);
        end
        if (xbar_pf_grant[gb]) begin
          sb.grant(gb, int'(pf_req_core[gb*3+:3]), line_t'(pf_req_addr[gb*PA_W+6+:LA_W]));
        end
        if (sb.errors != 0) fail(sb.first_error);
      end
    end
  end

  // CONTROLS
  // Registers change just after a rising edge, as the register block's do.
  task automatic set_core(int core, int degree, int distance);
    @(posedge clk);
    #1;
    ctl_pf_degree[core*3+:3] = 3'(degree);
    ctl_pf_distance[core*4+:4] = 4'(distance);
    model[core].degree = degree;
    model[core].distance = distance;
  endtask

  task automatic set_enable(int core, bit on);
    @(posedge clk);
    #1;
    ctl_pf_enable[core] = on;
  endtask

  task automatic do_reset(int hold, int init_delay);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    ctl_init_done = 1'b0;
    repeat (hold) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (init_delay) @(posedge clk);
    #1;
    ctl_init_done = 1'b1;
  endtask

  // Waits for the plan to run out and the heads to stay empty.
  task automatic drain();
    longint start = cycle;
    int idle = 0;
    bit [BANKS-1:0] held;
    while (plan_line.num() != 0) @(posedge clk);
    while (idle < QUIET) begin
      @(posedge clk);
      held = 0;
      for (int b = 0; b < BANKS; b++) held[b] = dut.iss_queued[b];
      idle = (held == 0) ? idle + 1 : 0;
      if (cycle - start > DRAIN_LIMIT) fail("drain did not finish");
    end
  endtask

  // CHECKS
  // Every line the model requested was granted or dropped for a reason.
  task automatic check_done(string what);
    if (sb.left() != 0)
      fail($sformatf("%s: %0d lines neither granted nor dropped", what, sb.left()));
  endtask

  // The model's first lines for a page match a hand-computed window.
  task automatic check_window(string what, int core, line_t page, line_t expected[$]);
    line_t seen[$];
    foreach (history[core][i]) begin
      if (history[core][i] / PAGE_LINES == page && seen.size() < expected.size())
        seen.push_back(history[core][i]);
    end
    if (seen != expected)
      fail($sformatf("%s: model requested %p, rule gives %p", what, seen, expected));
  endtask

  function automatic line_t_q window(line_t miss, int stride, int first, int last);
    line_t_q q;
    for (int k = first; k <= last; k++) begin
      longint offset = longint'(miss % PAGE_LINES) + longint'(stride) * k;
      if (offset < 0 || offset >= PAGE_LINES) break;
      q.push_back((miss / PAGE_LINES) * PAGE_LINES + line_t'(offset));
    end
    return q;
  endfunction

  // Pages spread over the address space, away from each other.
  function automatic line_t page_line(int index);
    return (line_t'(index) * 977 + 12345) * PAGE_LINES;
  endfunction

  `include "pf_tests.svh"

  initial begin
    geom = new(BANKS, SETS);
    sb   = new(geom, 2);
    foreach (model[c]) model[c] = new();
    mshr_walk = new[BANKS];
    cycle = 0;
    errors = 0;
    passed = 1'b0;
    ctl_init_done = 1'b0;
    ctl_pf_enable = '1;
    ctl_pf_degree = '0;
    ctl_pf_distance = '0;
    ctl_pf_threshold = 6'd16;
    bank_miss_valid = '0;
    bank_miss_core = '0;
    bank_miss_line = '0;
    bank_mshr_used = '0;
    allow = '1;
    for (int c = 0; c < NCORE; c++) begin
      ctl_pf_degree[c*3+:3]   = 3'd4;
      ctl_pf_distance[c*4+:4] = 4'd2;
    end
    if (!$value$plusargs("test=%s", test)) test = "stride";

    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    #1;
    ctl_init_done = 1'b1;

    run_test(test);

    drain();
    check_done(test);
    $display("prefetch %s: %0d cycles, %0d lines requested, %0d granted, %0d dropped by full jobs,",
             test, cycle, sb.requested, sb.granted, sb.job_dropped);
    $display("  %0d by full queues, %0d filtered, %0d by disabled cores, %0d throttled head cycles",
             sb.full_dropped, sb.filtered, sb.disabled, throttled_cycles);
    passed = errors == 0 && sb.errors == 0;
    $finish;
  end

  final if (passed) $display("TEST PASSED");

  // WATCHDOG
  initial begin
    int limit;
    if (!$value$plusargs("limit=%d", limit)) limit = 400000;
    repeat (limit) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

endmodule
