// Test sequences of tb_prefetch, included in the module.

function automatic int knob(string name, int value);
  int v;
  if ($value$plusargs({name, "=%d"}, v)) return v;
  return value;
endfunction

task automatic set_all(int degree, int distance);
  for (int c = 0; c < NCORE; c++) set_core(c, degree, distance);
endtask

int lossless_mark;

task automatic mark_lossless();
  lossless_mark = sb.job_dropped + sb.full_dropped;
endtask

// Drains, then checks that every requested line was accounted for and, with
// +lossless=1, that none was dropped since the mark.
task automatic finish_phase(string what);
  drain();
  check_done(what);
  if (knob("lossless", 0) && sb.job_dropped + sb.full_dropped != lossless_mark)
    fail($sformatf(
         "%s: %0d lines dropped on a quiet load",
         what,
         sb.job_dropped + sb.full_dropped - lossless_mark
         ));
endtask

// CONSTANT STRIDES
// Each core walks its own pages with its own stride. The first window of
// every run is checked against the rule by hand.
task automatic t_stride(bit down);
  int strides[8] = '{2, 3, 5, 7, 9, 6, 11, 13};
  int cores = knob("cores", 4);
  int gap = knob("gap", 6);
  int degree = knob("degree", 3);
  int distance = knob("distance", 2);
  line_t start[NCORE];
  int stride[NCORE];
  mark_lossless();

  set_all(degree, distance);
  for (int c = 0; c < cores; c++) begin
    stride[c] = down ? -strides[c] : strides[c];
    start[c]  = page_line(c) + (down ? 60 : 3);
    void'(plan_run(c, start[c], stride[c], 3 * PAGE_LINES / strides[c], gap, 1 + 3 * c));
  end
  finish_phase("stride");

  for (int c = 0; c < cores; c++) begin
    line_t miss = line_t'(longint'(start[c]) + 3 * stride[c]);
    check_window($sformatf("core %0d stride %0d", c, stride[c]), c, start[c] / PAGE_LINES, window(
                 miss, stride[c], distance, distance + degree - 1));
  end
  if (sb.granted == 0) fail("no prefetch granted");
endtask

// SEQUENTIAL STREAMS
task automatic t_stream(bit down);
  int cores = knob("cores", 4);
  int gap = knob("gap", 4);
  int degree = knob("degree", 4);
  int distance = knob("distance", 3);
  int step = down ? -1 : 1;
  line_t start[NCORE];
  mark_lossless();

  set_all(degree, distance);
  for (int c = 0; c < cores; c++) begin
    start[c] = page_line(10 + c) + (down ? 58 : 5);
    void'(plan_run(c, start[c], step, 150, gap, 1 + 2 * c));
  end
  finish_phase("stream");

  for (int c = 0; c < cores; c++) begin
    line_t miss = line_t'(longint'(start[c]) + 2 * step);
    check_window($sformatf("core %0d stream", c), c, start[c] / PAGE_LINES, window(
                 miss, step, distance, distance + degree - 1));
  end
  if (sb.granted == 0) fail("no prefetch granted");
endtask

// STREAM OUT OF ORDER
// After an ordered start, lines are swapped, skipped or delayed, as misses
// reach the prefetcher from four banks.
task automatic t_stream_reorder();
  int cores = knob("cores", 2);
  int gap = knob("gap", 4);
  int triggers0[NCORE];
  mark_lossless();

  set_all(knob("degree", 3), knob("distance", 2));
  for (int c = 0; c < cores; c++) begin
    int step = (c % 2 == 0) ? 1 : -1;
    line_t base = page_line(20 + c) + ((step > 0) ? 2 : 61);
    line_t order[$];
    longint at = cycle + 1 + c;
    triggers0[c] = model[c].triggers;
    for (int i = 0; i < 200; i++) order.push_back(line_t'(longint'(base) + step * i));
    for (int i = 4; i + 4 < order.size(); i += 3) begin
      line_t late;
      case ($urandom_range(
          4
      ))
        0: begin
          late = order[i];
          order[i] = order[i+1];
          order[i+1] = late;
        end
        1: order.delete(i);
        2: begin
          // three lines skipped, a jump of four
          order.delete(i);
          order.delete(i);
          order.delete(i);
        end
        3: begin
          // a line three behind the newest miss
          late = order[i];
          order.delete(i);
          order.insert(i + 3, late);
        end
        default: ;
      endcase
    end
    foreach (order[i]) at = plan(at, c, order[i]) + gap;
  end
  finish_phase("stream_reorder");
  for (int c = 0; c < cores; c++) begin
    if (model[c].triggers - triggers0[c] < 60)
      fail($sformatf("core %0d stream triggered only %0d times", c, model[c].triggers - triggers0[c]
           ));
  end
endtask

// SEVERAL CORES INTERLEAVED
task automatic t_interleave();
  int gap = knob("gap", 16);
  mark_lossless();

  set_all(knob("degree", 3), knob("distance", 2));
  for (int c = 0; c < NCORE; c++) begin
    int stride = (c % 2 == 0) ? (c + 3) : ((c % 4 == 1) ? 1 : -1);
    if (c == 6) stride = -5;
    void'(plan_run(c, page_line(30 + c) + 32, stride, 120, gap, 1 + 2 * c));
  end
  finish_phase("interleave");
  for (int c = 0; c < NCORE; c++) begin
    if (sb.granted_core[c] == 0) fail($sformatf("core %0d got no prefetch", c));
  end
endtask

// FOUR BANKS IN ONE CYCLE, FOUR CORES
// Each core streams in a page chosen so that the four cores' lines of
// the same offset fall in four banks.
task automatic t_burst();
  int gap = knob("gap", 8);
  line_t page[4];
  int full0 = full_cycles;
  mark_lossless();

  set_all(knob("degree", 3), knob("distance", 2));
  for (int i = 0; i < 4; i++) begin
    line_t p = page_line(40 + 8 * i) / PAGE_LINES;
    int tries = 0;
    forever begin
      bit clash = 0;
      for (int j = 0; j < PAGE_LINES; j++) begin
        for (int o = 0; o < i; o++) begin
          if (geom.bank_of(p * PAGE_LINES + j) == geom.bank_of(page[o] * PAGE_LINES + j)) clash = 1;
        end
      end
      if (!clash) break;
      p++;
      tries++;
      if (tries > 4096) fail("no four pages fall in four banks");
    end
    page[i] = p;
  end
  for (int j = 0; j < 100; j++) begin
    longint at = cycle + 1 + j * gap;
    for (int i = 0; i < 4; i++) void'(plan(at, i, page[i] * PAGE_LINES + 10 + j));
  end
  finish_phase("burst");
  if (full_cycles - full0 < 100)
    fail($sformatf("only %0d cycles had four misses", full_cycles - full0));
  for (int i = 0; i < 4; i++)
    if (sb.granted_core[i] == 0) fail($sformatf("core %0d got no prefetch", i));
endtask

// FOUR BANKS IN ONE CYCLE, ONE CORE
// Four neighbouring lines arrive together and are trained in bank order.
// In a page whose bank order is address order the stream must train.
task automatic t_burst_one();
  int gap = knob("gap", 6);
  line_t p = page_line(50) / PAGE_LINES;
  bit ordered = 1;
  int triggers0 = model[0].triggers;
  mark_lossless();

  set_all(knob("degree", 4), knob("distance", 4));
  for (int i = 0; i < 4096; i++) begin
    bit same = 1;
    for (int j = 0; j < PAGE_LINES; j++)
    if (geom.bank_of((p + i) * PAGE_LINES + j) != j % BANKS) same = 0;
    if (same) begin
      p = p + i;
      break;
    end
  end
  for (int j = 0; j < PAGE_LINES; j++)
    if (geom.bank_of(p * PAGE_LINES + j) != j % BANKS) ordered = 0;

  for (int g = 0; g < 2 * PAGE_LINES / 4; g++) begin
    longint at = cycle + 1 + g * gap;
    for (int j = 0; j < 4; j++) void'(plan(at, 0, p * PAGE_LINES + 4 * g + j));
  end
  finish_phase("burst_one");
  if (ordered && model[0].triggers == triggers0) fail("stream in address order did not train");
endtask

// TRAINING QUEUE OVERFLOW
// Four misses a cycle for eight cycles: the queue keeps one a cycle.
task automatic t_overflow();
  int dropped0 = model[0].dropped_misses;
  mark_lossless();

  set_all(knob("degree", 3), knob("distance", 2));
  for (int r = 0; r < 6; r++) begin
    line_t base = page_line(60 + r) + 8;
    for (int g = 0; g < 8; g++) begin
      for (int j = 0; j < 4; j++) void'(plan(cycle + 1 + r * 40 + g, 0, base + 4 * g + j));
    end
  end
  finish_phase("overflow");
  if (model[0].dropped_misses == dropped0) fail("the training queue never overflowed");
  if (sb.granted == 0) fail("no prefetch granted");
endtask

// RANDOM MISSES
// Each miss is drawn again while the rule says it would trigger, so
// nothing may be requested.
task automatic t_no_trigger();
  int per_core = knob("misses", 300);
  int gap = knob("gap", 3);
  pf_core_ref planner[NCORE];
  longint last[NCORE];
  int restrides0 = 0;

  set_all(7, 1);
  foreach (model[c]) restrides0 += model[c].restrides;
  foreach (planner[c]) planner[c] = model[c].copy();
  for (int i = 0; i < per_core; i++) begin
    for (int c = 0; c < NCORE; c++) begin
      line_t line;
      do begin
        line = page_line(100 + 3 * c + $urandom_range(2)) + $urandom_range(PAGE_LINES - 1);
      end while (planner[c].would_trigger(
          line
      ));
      planner[c].train(line);
      // A core's misses keep their order whatever cycle their bank has free.
      last[c] = plan((last[c] > cycle + i * gap) ? last[c] + 1 : cycle + 1 + i * gap, c, line);
    end
  end
  drain();
  begin
    int restrides = -restrides0;
    foreach (model[c]) restrides += model[c].restrides;
    if (restrides < per_core) fail($sformatf("only %0d stride changes trained", restrides));
  end
  if (sb.requested != 0 || sb.granted != 0)
    fail($sformatf(
         "%0d lines requested and %0d granted from random misses", sb.requested, sb.granted));
endtask

// PAGE BOUNDARY
// Streams and strides run into both ends of their pages with windows
// longer than what is left of the page.
task automatic t_page_edge();
  int gap = knob("gap", 8);
  line_t up = page_line(70) + 50;
  line_t down = page_line(71) + 13;
  line_t_q expect_up;
  line_t_q expect_down;
  mark_lossless();

  set_core(0, 7, 4);
  set_core(1, 7, 4);
  set_core(2, 7, 2);
  set_core(3, 7, 15);
  void'(plan_run(0, up, 1, 40, gap, 1));
  void'(plan_run(1, down, -1, 40, gap, 2));
  void'(plan_run(2, page_line(72) + 20, 5, 30, gap, 3));
  void'(plan_run(3, page_line(73) + 40, -3, 40, gap, 4));
  finish_phase("page_edge");

  // Lines 56 to 63 from the misses at 52 and 53, nothing past the page.
  for (int i = 56; i < PAGE_LINES; i++) expect_up.push_back((up / PAGE_LINES) * PAGE_LINES + i);
  for (int i = 7; i >= 0; i--) expect_down.push_back((down / PAGE_LINES) * PAGE_LINES + i);
  check_page("stream up", 0, up / PAGE_LINES, expect_up);
  check_page("stream down", 1, down / PAGE_LINES, expect_down);
endtask

// COVER AFTER A LOWER DISTANCE
// A trigger sets the cover to distance + degree - 1 even when the cover left
// by a longer window is higher, so the lines past the new window are
// requested again from the next miss on.
task automatic t_cover_lower();
  int gap = knob("gap", 12);
  line_t page = page_line(90);
  line_t_q expected;
  mark_lossless();

  set_core(0, 1, 8);
  void'(plan_run(0, page + 4, 1, 3, gap, 1));
  finish_phase("cover_lower, distance 8");
  set_core(0, 1, 1);
  void'(plan_run(0, page + 7, 1, 7, gap, 1));
  finish_phase("cover_lower, distance 1");

  expected.push_back(page + 14);
  for (int i = 9; i <= 14; i++) expected.push_back(page + line_t'(i));
  check_page("cover_lower", 0, page / PAGE_LINES, expected);
endtask

task automatic check_page(string what, int core, line_t page, line_t_q expected);
  line_t seen[$];
  foreach (history[core][i])
    if (history[core][i] / PAGE_LINES == page) seen.push_back(history[core][i]);
  if (seen != expected)
    fail($sformatf("%s: model requested %p, rule gives %p", what, seen, expected));
endtask

// DEGREE AND DISTANCE
// Every core has its own setting. A zero counts as one.
task automatic t_degree_distance();
  int pairs[8][2] = '{'{1, 1}, '{7, 15}, '{3, 4}, '{7, 1}, '{1, 15}, '{0, 0}, '{5, 8}, '{2, 3}};
  int cores = knob("cores", NCORE);
  int gap = knob("gap", 12);

  for (int round = 0; round < 2; round++) begin
    line_t start[NCORE];
    int stride[NCORE];
    int degree[NCORE];
    int distance[NCORE];
    mark_lossless();
    for (int c = 0; c < cores; c++) begin
      degree[c]   = pairs[(c+3*round)%8][0];
      distance[c] = pairs[(c+3*round)%8][1];
      set_core(c, degree[c], distance[c]);
    end
    for (int c = 0; c < cores; c++) begin
      stride[c] = (c % 2 == 0) ? 1 : 3;
      if (round == 1) stride[c] = -stride[c];
      start[c] = page_line(80 + 10 * round + c) + ((round == 1) ? 63 : 0);
      void'(plan_run(c, start[c], stride[c], 40, gap, 1 + 3 * c));
    end
    finish_phase("degree_distance");
    for (int c = 0; c < cores; c++) begin
      int x = (distance[c] == 0) ? 1 : distance[c];
      int d = (degree[c] == 0) ? 1 : degree[c];
      int confirm = (stride[c] == 1 || stride[c] == -1) ? 2 : 3;
      line_t miss = line_t'(longint'(start[c]) + confirm * stride[c]);
      check_window($sformatf("core %0d degree %0d distance %0d", c, degree[c], distance[c]), c,
                   start[c] / PAGE_LINES, window(miss, stride[c], x, x + d - 1));
    end
  end
endtask

// MSHR THROTTLE
task automatic t_throttle();
  int granted0;
  set_all(knob("degree", 4), knob("distance", 2));

  // counts walking across the threshold
  ctl_pf_threshold = 6'd8;
  mshr_mode = 1;
  foreach (mshr_walk[b]) mshr_walk[b] = 6 + b;
  for (int c = 0; c < 4; c++)
    void'(plan_run(c, page_line(120 + c), (c % 2 == 0) ? 1 : 5, 300, 5, 1 + c));
  drain();
  if (throttled_cycles == 0) fail("no head was ever held back");
  if (sb.granted == 0) fail("no prefetch granted under the walking counts");

  // threshold 0 and counts at the threshold take nothing
  @(posedge clk);
  #1;
  ctl_pf_threshold = 6'd0;
  // A head offered under the old threshold may still be granted.
  repeat (3) @(posedge clk);
  granted0 = sb.granted;
  for (int c = 0; c < 4; c++) void'(plan_run(c, page_line(130 + c), 1, 60, 4, 1 + c));
  while (plan_line.num() != 0) @(posedge clk);
  repeat (100) @(posedge clk);
  #1;
  mshr_mode = 2;
  mshr_fixed = 12;
  ctl_pf_threshold = 6'd12;
  for (int c = 0; c < 4; c++) void'(plan_run(c, page_line(140 + c), 1, 60, 4, 1 + c));
  while (plan_line.num() != 0) @(posedge clk);
  repeat (100) @(posedge clk);
  if (sb.granted != granted0) fail("prefetch granted at or above the threshold");

  // below the threshold again the held heads go
  #1;
  mshr_fixed = 11;
  repeat (50) @(posedge clk);
  if (sb.granted == granted0) fail("held heads not sent once the count fell");
  mshr_mode = 0;
  ctl_pf_threshold = 6'd16;
endtask

// GRANT DELAYS
task automatic t_grant_delay();
  grant_pct = knob("grant_pct", 20);
  set_all(knob("degree", 5), knob("distance", 2));
  for (int c = 0; c < NCORE; c++) begin
    void'(plan_run(c, page_line(150 + c) + 7, (c % 3 == 0) ? -1 : c + 1, 200, 3, 1 + c));
  end
  while (plan_line.num() != 0) @(posedge clk);
  grant_pct = 100;
  drain();
  if (sb.granted == 0) fail("no prefetch granted");
  if (sb.full_dropped == 0) fail("slow grants dropped nothing");
endtask

// FULL QUEUE
// One bank grants nothing for a while. After the stall limit its lines are
// dropped, and only its lines: the other banks and the cores' generators
// keep going.
task automatic t_queue_full();
  int hold = knob("hold", 0);
  int gap = knob("gap", 8);
  int granted_hold;
  int granted_other;
  int taken0;
  int full0[];

  set_all(knob("degree", 3), knob("distance", 2));
  full0 = sb.full_bank;
  granted_hold = sb.granted_bank[hold];
  granted_other = sb.granted - granted_hold;
  taken0 = sb.taken;
  hold_bank = hold;
  for (int c = 0; c < 4; c++) void'(plan_run(c, page_line(160 + c) + 1, 1, 150, gap, 1 + 2 * c));
  while (plan_line.num() != 0) @(posedge clk);
  repeat (50) @(posedge clk);
  if (sb.granted_bank[hold] != granted_hold) fail("held bank was granted");
  if (sb.full_bank[hold] - full0[hold] < 100) fail("held bank dropped too little");
  if (BANKS > 1 && sb.granted - sb.granted_bank[hold] - granted_other < 100)
    fail("other banks stalled behind the held one");
  if (sb.taken - taken0 < 400) fail("generators stalled behind the held bank");
  hold_bank = -1;
  finish_phase("queue_full");
  if (sb.granted_bank[hold] == granted_hold) fail("held bank sent nothing after release");
endtask

// DUPLICATES
// Two cores stream through the same pages a cycle apart. The filter keeps
// one copy of each line, and every line is still sent.
task automatic t_dup_filter();
  mark_lossless();
  set_all(knob("degree", 4), knob("distance", 2));
  void'(plan_run(0, page_line(170) + 3, 1, 180, 6, 1));
  void'(plan_run(1, page_line(170) + 3, 1, 180, 6, 2));
  finish_phase("dup_filter");
  if (sb.filtered == 0) fail("no duplicate was filtered");
  if (sb.job_dropped + sb.full_dropped == lossless_mark) begin
    for (int c = 0; c < 2; c++) begin
      foreach (history[c][i]) begin
        if (!sb.granted_lines.exists(history[c][i]))
          fail($sformatf("line %h never sent", history[c][i]));
      end
    end
  end
endtask

// ENABLE
task automatic t_enable_off();
  int granted0;
  line_t base = page_line(180) + 2;
  int history0;
  mark_lossless();

  set_all(knob("degree", 3), knob("distance", 2));
  void'(plan_run(0, base, 1, 40, 5, 1));
  finish_phase("enabled");
  if (sb.granted_core[0] == 0) fail("no prefetch while enabled");

  set_enable(0, 0);
  repeat (3) @(posedge clk);
  granted0 = sb.granted_core[0];
  history0 = history[0].size();
  void'(plan_run(0, base + 40, 1, 40, 5, 1));
  drain();
  if (history[0].size() != history0 || sb.granted_core[0] != granted0)
    fail("prefetches while the core is disabled");

  // Training starts again from an empty table after the enable.
  set_enable(0, 1);
  repeat (3) @(posedge clk);
  begin
    line_t restart = base + 90;
    void'(plan_run(0, restart, 1, 40, 5, 1));
    finish_phase("enabled again");
    check_window("restart", 0, restart / PAGE_LINES, window(restart + 2, 1, 2, 4));
  end

  // Turned off in the middle of a stream, the core stops at once.
  void'(plan_run(0, base + 200, 1, 200, 2, 1));
  repeat (150) @(posedge clk);
  set_enable(0, 0);
  repeat (10) @(posedge clk);
  history0 = history[0].size();
  granted0 = sb.granted_core[0];
  drain();
  if (history[0].size() != history0) fail("model requested lines while disabled");
  set_enable(0, 1);
endtask

// RANDOM TRAFFIC
// Streams, strides and noise from every core against random grants and
// MSHR counts. With resets, some runs are cut short by a reset.
task automatic random_segment(int length, bit with_enables);
  longint stop = cycle + length;
  while (cycle < stop) begin
    int c = $urandom_range(NCORE - 1);
    int kind = $urandom_range(9);
    line_t start = page_line(200 + $urandom_range(400)) + $urandom_range(PAGE_LINES - 1);
    case (kind)
      0, 1, 2:
      void'(plan_run(
          c, start, ($urandom_range(1) != 0) ? 1 : -1, $urandom_range(80, 10), $urandom_range(6, 1)
      ));
      3, 4, 5: begin
        int s = $urandom_range(20, 2);
        void'(plan_run(
            c, start, ($urandom_range(1) != 0) ? s : -s, $urandom_range(30, 4), $urandom_range(8, 1)
        ));
      end
      default: begin
        for (int i = 0; i < 10; i++) begin
          void'(plan(
              cycle + 1 + $urandom_range(
                  40
              ),
              c,
              page_line(
                  200 + $urandom_range(20)
              ) + $urandom_range(
                  PAGE_LINES - 1)
          ));
        end
      end
    endcase
    if (with_enables && $urandom_range(19) == 0) begin
      int e = $urandom_range(NCORE - 1);
      set_enable(e, 0);
      repeat ($urandom_range(20, 1)) @(posedge clk);
      set_enable(e, 1);
    end
    repeat ($urandom_range(12, 1)) @(posedge clk);
  end
endtask

task automatic t_random_mix();
  int segments = knob("segments", 6);
  for (int s = 0; s < segments; s++) begin
    for (int c = 0; c < NCORE; c++) set_core(c, $urandom_range(7), $urandom_range(15));
    grant_pct = $urandom_range(100, 20);
    mshr_mode = $urandom_range(1);
    foreach (mshr_walk[b]) mshr_walk[b] = $urandom_range(20);
    @(posedge clk);
    #1;
    ctl_pf_threshold = 6'($urandom_range(24, 4));
    random_segment(3000, 1);
    while (plan_line.num() != 0) @(posedge clk);
    grant_pct = 100;
    mshr_mode = 0;
    @(posedge clk);
    #1;
    ctl_pf_threshold = 6'd16;
    drain();
  end
  if (sb.granted == 0) fail("no prefetch granted");
endtask

// RESET IN THE MIDDLE OF TRAFFIC
// Nothing is offered in reset or before init, and nothing requested before
// a reset is sent after it.
task automatic t_reset_mid();
  int resets = knob("resets", 4);
  for (int r = 0; r < resets; r++) begin
    // Degree and distance change only between rounds, when no miss is in
    // flight, so the model and the RTL use the same values.
    while (plan_line.num() != 0) @(posedge clk);
    drain();
    set_all($urandom_range(7, 1), $urandom_range(15, 1));
    grant_pct = $urandom_range(100, 30);
    fork
      random_segment(4000, 0);
      begin
        repeat ($urandom_range(3000, 500)) @(posedge clk);
        do_reset($urandom_range(5, 1), $urandom_range(30, 0));
      end
    join
  end
  grant_pct = 100;
  drain();
  begin
    mark_lossless();
    set_all(3, 2);
    for (int c = 0; c < 4; c++)
    void'(plan_run(c, page_line(700 + c) + 4, 2 * c + 1, 60, 12, 1 + 3 * c));
    finish_phase("after reset");
    if (sb.granted == 0) fail("no prefetch after reset");
  end
endtask

task automatic run_test(string name);
  case (name)
    "stride": t_stride(0);
    "stride_down": t_stride(1);
    "stream_up": t_stream(0);
    "stream_down": t_stream(1);
    "stream_reorder": t_stream_reorder();
    "interleave": t_interleave();
    "burst": t_burst();
    "burst_one": t_burst_one();
    "overflow": t_overflow();
    "no_trigger": t_no_trigger();
    "page_edge": t_page_edge();
    "degree_distance": t_degree_distance();
    "cover_lower": t_cover_lower();
    "throttle": t_throttle();
    "grant_delay": t_grant_delay();
    "queue_full": t_queue_full();
    "dup_filter": t_dup_filter();
    "enable_off": t_enable_off();
    "random_mix": t_random_mix();
    "reset_mid": t_reset_mid();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
