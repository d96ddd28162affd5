module fifo_tb;

  parameter int DEPTH = 2;
  parameter int WIDTH = 8;

  localparam int COUNT_W = $clog2(DEPTH + 1);

  // PLUSARGS
  int max_cycles;
  int pushes;
  int resets;
  int reset_gap;
  int phase_length;

  initial begin
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("pushes=%d", pushes)) pushes = 20000;
    if (!$value$plusargs("resets=%d", resets)) resets = 0;
    if (!$value$plusargs("reset_gap=%d", reset_gap)) reset_gap = 400;
    if (!$value$plusargs("phase=%d", phase_length)) phase_length = 60;
  end

  // CLOCK AND WATCHDOG
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  bit passed = 1'b0;

  always #5ns clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) fail($sformatf("watchdog expired after %0d cycles", cycle));
  end

  function automatic void fail(string reason);
    $display("TEST FAILED: cycle %0d: %s", cycle, reason);
    $fatal(1);
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH+31:0] bits = {$urandom, $urandom, $urandom, $urandom, $urandom};
    return bits[WIDTH-1:0];
  endfunction

  // DUT
  logic               in_valid = 1'b0;
  logic               in_ready;
  logic [  WIDTH-1:0] in_data;
  logic               out_valid;
  logic               out_ready = 1'b0;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  cl2_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  // RESET INJECTION
  int resets_done = 0;

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int k = 0; k < resets; k++) begin
      repeat ($urandom_range(reset_gap, reset_gap / 4)) @(posedge clk);
      #($urandom_range(9, 1) * 1ns);
      rst_n = 1'b0;
      #0.5ns;
      if (count !== '0 || out_valid !== 1'b0)
        fail($sformatf("count %0d out_valid %b right after reset was asserted", count, out_valid));
      repeat ($urandom_range(3, 1)) @(posedge clk);
      resets_done++;
      rst_n <= 1'b1;
    end
  end

  // QUEUE MODEL AND CHECKS
  logic [WIDTH-1:0] model[$];
  int push_pct;
  int pop_pct;
  int phase_left = 0;
  int pushed = 0;
  int popped = 0;

  // Coverage counts
  int full_cycles = 0;
  int empty_cycles = 0;
  int push_refused = 0;
  int full_pops = 0;
  int empty_pushes = 0;
  int both_moves = 0;

  always @(posedge clk) begin
    bit push;
    bit pop;

    if (!rst_n) begin
      if (cycle >= 2 && (count !== '0 || out_valid !== 1'b0))
        fail($sformatf("count %0d out_valid %b in reset", count, out_valid));
      model.delete();
      in_valid  <= 1'b0;
      out_ready <= 1'b0;
    end else begin
      if ($isunknown({in_ready, out_valid, count}))
        fail("in_ready, out_valid or count unknown out of reset");

      // Outputs against the model
      if (count != COUNT_W'(model.size()))
        fail($sformatf("count %0d, model holds %0d", count, model.size()));
      if (out_valid != (model.size() != 0))
        fail($sformatf("out_valid %b with %0d entries", out_valid, model.size()));
      if (in_ready != (model.size() != DEPTH))
        fail($sformatf("in_ready %b with %0d of %0d entries", in_ready, model.size(), DEPTH));
      if (out_valid && out_data != model[0])
        fail($sformatf("out_data %h, expected %h", out_data, model[0]));

      push = in_valid && model.size() != DEPTH;
      pop  = out_ready && model.size() != 0;

      if (model.size() == DEPTH) full_cycles++;
      if (model.size() == 0) empty_cycles++;
      if (in_valid && model.size() == DEPTH) push_refused++;
      if (in_valid && out_ready && model.size() == DEPTH) full_pops++;
      if (in_valid && out_ready && model.size() == 0) empty_pushes++;
      if (push && pop) both_moves++;

      if (pop) begin
        void'(model.pop_front());
        popped++;
      end
      if (push) begin
        model.push_back(in_data);
        pushed++;
      end

      // Rate phases
      // Runs of high and low rates fill and drain the FIFO repeatedly.
      if (phase_left == 0) begin
        phase_left = $urandom_range(phase_length, 1);
        push_pct = $urandom_range(4, 0) * 25;
        pop_pct = $urandom_range(4, 0) * 25;
      end else begin
        phase_left--;
      end

      // The producer holds a refused item, the consumer may drop ready at will
      if (!in_valid || push) begin
        in_valid <= pushed < pushes && chance(push_pct);
        in_data  <= random_data();
      end
      out_ready <= chance(pop_pct);

      // End of test
      // A one-entry FIFO never pushes and pops in one cycle, so that point is
      // not required there.
      if (pushed >= pushes && model.size() == 0 && resets_done == resets && !passed) begin
        if (full_cycles == 0 || empty_cycles == 0 || push_refused == 0 || full_pops == 0 ||
            empty_pushes == 0 || (DEPTH > 1 && both_moves == 0))
          fail($sformatf("coverage hole: full %0d empty %0d refused %0d full+pop %0d empty+push %0d push+pop %0d",
                         full_cycles, empty_cycles, push_refused, full_pops, empty_pushes,
                         both_moves));
        $display("DEPTH %0d WIDTH %0d: %0d pushed, %0d popped, full %0d, empty %0d, refused %0d, resets %0d",
                 DEPTH, WIDTH, pushed, popped, full_cycles, empty_cycles, push_refused,
                 resets_done);
        passed = 1'b1;
        $finish;
      end
    end
  end

  // Printed after the simulator's $finish message, so that it is the last
  // line of the log
  final if (passed) $display("TEST PASSED");

endmodule
