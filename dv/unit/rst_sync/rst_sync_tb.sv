module rst_sync_tb;

  // PLUSARGS
  int steps;
  int max_cycles;

  initial begin
    if (!$value$plusargs("steps=%d", steps)) steps = 2000;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 200000;
  end

  // CLOCK AND WATCHDOG
  // The clock can be stopped, and then stays low. Every change of rst_n_in
  // is placed at least 1 ns away from a rising edge, where the synchronizer
  // would be metastable.
  logic clk = 1'b0;
  bit clock_on = 1'b0;
  longint cycle = 0;
  longint ticks = 0;
  bit passed = 1'b0;

  always begin
    #5ns;
    ticks++;
    if (clock_on) clk = ~clk;
    if (ticks > 2 * max_cycles) fail($sformatf("watchdog expired after %0d half periods", ticks));
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string reason);
    $display("TEST FAILED: %0t: %s", $realtime, reason);
    $fatal(1);
  endfunction

  // DUT
  logic rst_n_in = 1'b1;
  logic rst_n_out;

  cl2_rst_sync u_dut (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n_out)
  );

  // REFERENCE
  // Out of reset from the second rising edge that sees rst_n_in high.
  int high_edges = 0;
  logic expected = 1'b0;

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      high_edges = 0;
      expected   = 1'b0;
    end else if (high_edges < 2) begin
      high_edges++;
      expected = (high_edges == 2);
    end
  end

  // OUTPUT CHECK
  // Sampled shortly after every rising edge and every change of rst_n_in.
  // Two output changes between samples mean a glitch.
  bit checking = 1'b0;
  int changes = 0;
  logic last_seen;
  int rises = 0;
  int falls = 0;

  always @(rst_n_out) if (checking) changes++;

  always @(posedge clk or rst_n_in) begin
    #0.5ns;
    if (checking) begin
      if (rst_n_out !== expected)
        fail($sformatf("rst_n_out %b, expected %b (rst_n_in %b, %0d edges since release)",
                       rst_n_out, expected, rst_n_in, high_edges));
      if (changes > 1 || (changes == 1 && rst_n_out === last_seen))
        fail($sformatf("rst_n_out glitched, %0d changes since the last sample", changes));
      if (changes == 1 && rst_n_out) rises++;
      if (changes == 1 && !rst_n_out) falls++;
      changes   = 0;
      last_seen = rst_n_out;
    end
  end

  // STIMULUS
  int releases = 0;
  int running_asserts = 0;
  int stopped_asserts = 0;
  int stopped_releases = 0;
  int short_releases = 0;
  int low_pulses = 0;

  task automatic near_edge_offset();
    @(posedge clk);
    #($urandom_range(80, 10) * 0.1ns);
  endtask

  task automatic wait_edges(int count);
    repeat (count) @(posedge clk);
  endtask

  initial begin
    // Put the flops in a known state without a clock edge
    #2ns;
    rst_n_in = 1'b0;
    #0.5ns;
    if (rst_n_out !== 1'b0) fail($sformatf("rst_n_out %b with no clock after reset", rst_n_out));
    last_seen = rst_n_out;
    checking  = 1'b1;
    #($urandom_range(30, 1) * 1ns);
    clock_on = 1'b1;
    wait_edges(3);

    for (int step = 0; step < steps; step++) begin
      case ($urandom_range(5, 0))
        0: begin
          // Release and hold
          if (!rst_n_in) begin
            near_edge_offset();
            rst_n_in = 1'b1;
            releases++;
          end
          wait_edges($urandom_range(6, 1));
        end
        1: begin
          // Assert with the clock running
          if (rst_n_in) begin
            near_edge_offset();
            rst_n_in = 1'b0;
            running_asserts++;
          end
          wait_edges($urandom_range(4, 1));
        end
        2: begin
          // Release for a single edge only
          if (!rst_n_in) begin
            near_edge_offset();
            rst_n_in = 1'b1;
            near_edge_offset();
            rst_n_in = 1'b0;
            short_releases++;
          end
          wait_edges($urandom_range(3, 1));
        end
        3: begin
          // Short low pulse between two edges
          if (rst_n_in) begin
            @(posedge clk);
            #($urandom_range(40, 10) * 0.1ns);
            rst_n_in = 1'b0;
            #($urandom_range(40, 10) * 0.1ns);
            rst_n_in = 1'b1;
            low_pulses++;
          end
          wait_edges($urandom_range(4, 1));
        end
        4: begin
          // Assert and maybe release with the clock stopped
          @(negedge clk);
          clock_on = 1'b0;
          #($urandom_range(200, 10) * 0.1ns);
          if (rst_n_in) begin
            rst_n_in = 1'b0;
            stopped_asserts++;
          end
          #($urandom_range(200, 10) * 0.1ns);
          if ($urandom_range(1, 0)) begin
            rst_n_in = 1'b1;
            stopped_releases++;
          end
          #($urandom_range(200, 10) * 0.1ns);
          if (rst_n_out !== expected) fail("rst_n_out changed with the clock stopped");
          // Restart away from the next tick of the clock process
          @(ticks);
          #1ns;
          clock_on = 1'b1;
          wait_edges($urandom_range(4, 1));
        end
        default: wait_edges($urandom_range(20, 1));
      endcase
    end

    if (releases == 0 || running_asserts == 0 || stopped_asserts == 0 || stopped_releases == 0 ||
        short_releases == 0 || low_pulses == 0 || rises == 0 || falls == 0)
      fail($sformatf("coverage hole: releases %0d running asserts %0d stopped asserts %0d stopped releases %0d short releases %0d low pulses %0d",
                     releases, running_asserts, stopped_asserts, stopped_releases,
                     short_releases, low_pulses));
    $display("releases %0d, running asserts %0d, stopped asserts %0d, stopped releases %0d, short releases %0d, low pulses %0d, output rises %0d falls %0d",
             releases, running_asserts, stopped_asserts, stopped_releases, short_releases,
             low_pulses, rises, falls);
    passed = 1'b1;
    $finish;
  end

  // Printed after the simulator's $finish message, so that it is the last
  // line of the log
  final if (passed) $display("TEST PASSED");

endmodule
