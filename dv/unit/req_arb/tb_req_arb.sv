// Unit testbench for the per-bank request arbiter.
module tb_req_arb #(
    parameter int FILL = 0
);

  localparam int NSRC = 10;
  localparam int NROT = NSRC - FILL;  // sources in the rotation
  localparam int DEPTH = 3;  // requests a source can have waiting, as in the adapter pool
  localparam int BOUND = 2 * NROT - 1;  // grants to other sources a waiting head can see
  localparam logic [NSRC-1:0] ROT_MASK = (NSRC)'((1 << NROT) - 1);

  // MODES
  localparam int MODE_RANDOM = 0;
  localparam int MODE_SATURATE = 1;
  localparam int MODE_TOGGLE = 2;
  localparam int MODE_SPARSE = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NSRC-1:0] req_valid;
  logic [NSRC-1:0] src_ok;
  logic req_open;
  logic [NSRC*NSRC-1:0] src_older;
  logic [NSRC-1:0] grant;

  cl2_req_arb #(
      .NSRC(NSRC),
      .FILL(FILL)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(req_valid),
      .src_ok   (src_ok),
      .req_open (req_open),
      .src_older(src_older),
      .grant    (grant)
  );

  always #5 clk = ~clk;

  // SOURCE QUEUES
  longint unsigned queue[NSRC][$];  // arrival sequence numbers, oldest first
  longint unsigned next_seq;
  logic [NSRC-1:0] remove_next;

  // MODEL STATE
  logic [NSRC-1:0] model_served;
  logic [NSRC-1:0] model_last_grant;
  logic [NSRC-1:0] expected;

  // BOUND TRACKING
  longint unsigned watched_seq[NSRC];
  int waited[NSRC];
  int max_waited;

  // STATISTICS
  int grants;
  int grants_per_src[NSRC];
  int fill_grants;
  int fill_min;  // fill grants the test must see
  int errors;
  bit passed;
  int mode;
  int cycles;
  int arrival_pct;
  int ok_pct;
  int open_pct;

  task automatic fail(input string text);
    $display("TEST FAILED: %s (cycle time %0t)", text, $time);
    errors++;
    $fatal(1, "req_arb check failed");
  endtask

  function automatic logic [NSRC-1:0] model_pick(input logic [NSRC-1:0] valid,
                                                 input logic [NSRC-1:0] ok, input logic open);
    logic [NSRC-1:0] candidate;
    logic [NSRC-1:0] rotating;
    logic [NSRC-1:0] fresh;
    logic [NSRC-1:0] pool;
    logic [NSRC-1:0] result;
    longint unsigned best;
    int winner;
    candidate = valid & ok & ~model_last_grant;
    rotating = candidate & ROT_MASK;
    fresh = rotating & ~model_served;
    pool = (fresh != '0) ? fresh : rotating;
    result = '0;
    // Nothing unserved waiting ends the rotation, with or without a grant.
    if (fresh == '0) model_served = '0;
    // The fill source takes a slot only when no rotating source can, and it
    // leaves the rotation alone.
    if (FILL != 0 && open && pool == '0 && candidate[NSRC-1]) result[NSRC-1] = 1'b1;
    if (open && pool != '0) begin
      best   = '1;
      winner = -1;
      for (int s = 0; s < NSRC; s++) begin
        if (pool[s] && queue[s][0] < best) begin
          best   = queue[s][0];
          winner = s;
        end
      end
      result[winner] = 1'b1;
      model_served = model_served | result;
    end
    return result;
  endfunction

  // STIMULUS
  task automatic drive_inputs(input int cycle);
    for (int s = 0; s < NSRC; s++) begin
      bit arrive;
      case (mode)
        MODE_SATURATE: arrive = 1;
        MODE_SPARSE: arrive = ($urandom_range(99) < 3);
        default: arrive = ($urandom_range(99) < arrival_pct);
      endcase
      if (arrive && queue[s].size() < DEPTH) begin
        queue[s].push_back(next_seq);
        next_seq++;
      end
    end

    for (int s = 0; s < NSRC; s++) begin
      req_valid[s] = queue[s].size() != 0;
      case (mode)
        MODE_SATURATE: src_ok[s] = 1'b1;
        MODE_TOGGLE: src_ok[s] = ((cycle + s) % 3) != 0 ? ($urandom_range(99) < ok_pct) : 1'b0;
        default: src_ok[s] = $urandom_range(99) < ok_pct;
      endcase
    end

    case (mode)
      MODE_SATURATE: req_open = 1'b1;
      MODE_TOGGLE: req_open = cycle[0];
      default: req_open = $urandom_range(99) < open_pct;
    endcase

    for (int s = 0; s < NSRC; s++) begin
      for (int t = 0; t < NSRC; t++) begin
        src_older[s*NSRC+t] = (s != t) && req_valid[s] && req_valid[t] && queue[s][0] < queue[t][0];
        // Stale bits for empty sources are random, as the crossbar keeps them.
        if (s != t && !(req_valid[s] && req_valid[t])) src_older[s*NSRC+t] = $urandom_range(1);
      end
    end
  endtask

  // CHECKS ON A REGISTERED GRANT
  task automatic check_grant(input logic [NSRC-1:0] prev_valid, input logic [NSRC-1:0] prev_ok,
                             input logic prev_open, input logic [NSRC-1:0] prev_grant);
    if ($countones(grant) > 1) fail($sformatf("grant %b not one-hot", grant));
    if (grant != '0 && !prev_open) fail("grant without an open request slot");
    if ((grant & ~(prev_valid & prev_ok)) != '0)
      fail($sformatf("grant %b to an ineligible source", grant));
    if ((grant & prev_grant) != '0) fail("same source granted in consecutive cycles");
    if (grant != expected) fail($sformatf("grant %b, model expects %b", grant, expected));
  endtask

  // WAITING BOUND
  task automatic track_wait(input logic [NSRC-1:0] valid, input logic [NSRC-1:0] ok);
    for (int s = 0; s < NSRC; s++) begin
      if (!(valid[s] && ok[s]) || watched_seq[s] != queue[s][0]) begin
        waited[s] = 0;
        watched_seq[s] = (valid[s]) ? queue[s][0] : '1;
      end
    end
  endtask

  task automatic count_grant(input logic [NSRC-1:0] g);
    for (int s = 0; s < NSRC; s++) begin
      if (g[s]) begin
        grants++;
        grants_per_src[s]++;
        if (FILL != 0 && s == NSRC - 1) fill_grants++;
        for (int t = 0; t < NROT; t++) begin
          if (t != s && watched_seq[t] != '1) begin
            waited[t]++;
            if (waited[t] > max_waited) max_waited = waited[t];
            if (waited[t] > BOUND)
              fail($sformatf("source %0d head waited %0d grants, bound %0d", t, waited[t], BOUND));
          end
        end
      end
    end
  endtask

  // ROTATION UNDER SATURATION
  task automatic check_rotation();
    if (mode == MODE_SATURATE && grants % NROT == 0) begin
      for (int s = 0; s < NROT; s++) begin
        if (grants_per_src[s] != grants / NROT)
          fail($sformatf("source %0d has %0d of %0d grants", s, grants_per_src[s], grants));
      end
    end
    if (mode == MODE_SATURATE && fill_grants != 0) fail("fill source granted under saturation");
  endtask

  initial begin
    logic [NSRC-1:0] prev_valid;
    logic [NSRC-1:0] prev_ok;
    logic prev_open;
    logic [NSRC-1:0] prev_grant;

    if (!$value$plusargs("mode=%d", mode)) mode = MODE_RANDOM;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("arrival=%d", arrival_pct)) arrival_pct = 40;
    if (!$value$plusargs("ok=%d", ok_pct)) ok_pct = 70;
    if (!$value$plusargs("open=%d", open_pct)) open_pct = 50;
    if (!$value$plusargs("fill_min=%d", fill_min)) fill_min = 0;

    next_seq = 0;
    passed = 1'b0;
    model_served = '0;
    model_last_grant = '0;
    max_waited = 0;
    grants = 0;
    fill_grants = 0;
    errors = 0;
    prev_valid = '0;
    prev_ok = '0;
    prev_open = 1'b0;
    prev_grant = '0;
    remove_next = '0;
    for (int s = 0; s < NSRC; s++) begin
      watched_seq[s] = '1;
      waited[s] = 0;
      grants_per_src[s] = 0;
    end
    req_valid = '0;
    src_ok = '0;
    req_open = 1'b0;
    src_older = '0;
    expected = '0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);

      // Grant registered at the last edge, compared with the model.
      check_grant(prev_valid, prev_ok, prev_open, prev_grant);
      count_grant(grant);
      check_rotation();
      model_last_grant = grant;

      // The adapter drops a granted head one cycle after the grant is seen.
      for (int s = 0; s < NSRC; s++) begin
        if (remove_next[s]) void'(queue[s].pop_front());
      end
      remove_next = grant;

      drive_inputs(cycle);
      track_wait(req_valid, src_ok);
      expected = model_pick(req_valid, src_ok, req_open);
      prev_valid = req_valid;
      prev_ok = src_ok;
      prev_open = req_open;
      prev_grant = grant;
    end

    if (grants == 0) fail("no grants were made");
    if (fill_grants < fill_min)
      fail($sformatf("fill source granted %0d times, at least %0d expected", fill_grants, fill_min));
    $display("req_arb mode %0d fill %0d: %0d cycles, %0d grants (%0d to the fill source), longest head wait %0d grants (bound %0d)",
             mode, FILL, cycles, grants, fill_grants, max_waited, BOUND);
    passed = errors == 0;
    $finish;
  end

  // The pass line comes from a final block so that it follows the
  // simulator's own $finish message.
  final if (passed) $display("TEST PASSED");

  // WATCHDOG
  initial begin
    int limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = 20000;
    repeat (limit + 100) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

endmodule
