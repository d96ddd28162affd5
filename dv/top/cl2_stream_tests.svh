    // STREAMING MISSES
    // Every core stores to (or, for the clean stream, loads) each line of a
    // region larger than the L2, so once the sets are full every miss evicts
    // a dirty (or clean) line. The memory answers after a fixed latency with
    // every READY high.
    longint axi_from = -1;  // measurement window [axi_from, axi_to)
    longint axi_to = -1;
    bit axi_monitor_on;
    int reads_open[2];  // AR accepted, last R beat not yet seen
    int reads_open_max[2];
    longint reads_open_sum[2];
    int window_ar[2];
    int window_r_lines[2];
    int window_aw[2];
    int window_w_lines[2];
    int writes_open[2];  // AW accepted, B not yet seen
    int writes_open_max[2];
    longint writes_open_sum[2];

    // Write whose B is held, and what its line did meanwhile
    line_t held_line;
    bit hold_armed;
    bit hold_release;
    cl2_axi_write held_write;
    longint held_b_cycle = -1;
    longint held_ar_cycle = -1;  // first ARVALID for the held line

    localparam bit [11:0] REG_PERF_CTRL = 12'h400;
    localparam bit [11:0] REG_PERF_BANK = 12'h600;

    task automatic monitor_axi();
      forever begin
        @(negedge env.sys.clk);
        #4;
        foreach (env.mems[p]) begin
          cl2_axi_memory mem = env.mems[p];
          virtual cl2_axi_if vif = mem.vif;
          bit in_window = env.cycle >= axi_from && env.cycle < axi_to;

          // Line counts
          if (vif.arvalid && vif.arready) begin
            reads_open[p]++;
            if (in_window) window_ar[p]++;
          end
          if (vif.rvalid && vif.rready && vif.rlast) begin
            reads_open[p]--;
            if (in_window) window_r_lines[p]++;
          end
          if (vif.awvalid && vif.awready) begin
            writes_open[p]++;
            if (in_window) window_aw[p]++;
          end
          if (vif.bvalid && vif.bready) writes_open[p]--;
          if (in_window && vif.wvalid && vif.wready && vif.wlast) window_w_lines[p]++;
          if (in_window) begin
            reads_open_sum[p] += reads_open[p];
            if (reads_open[p] > reads_open_max[p]) reads_open_max[p] = reads_open[p];
            writes_open_sum[p] += writes_open[p];
            if (writes_open[p] > writes_open_max[p]) writes_open_max[p] = writes_open[p];
          end

          // Held write
          if (!hold_armed || geom.port_of(held_line) != p) continue;
          if (held_write == null)
            foreach (mem.responses[i])
              if (mem.responses[i].line == held_line) begin
                held_write = mem.responses[i];
                held_write.due = 64'h7fff_ffff_ffff;
              end
          if (held_write != null && hold_release && held_write.due > env.cycle) held_write.due = env.cycle;
          if (held_write != null && vif.bvalid && vif.bready && vif.bid == held_write.id && held_b_cycle < 0)
            held_b_cycle = env.cycle;
          if (vif.arvalid && line_t'(vif.araddr >> 6) == held_line && held_ar_cycle < 0) held_ar_cycle = env.cycle;
        end
      end
    endtask

    function void start_axi_monitor();
      if (axi_monitor_on) return;
      axi_monitor_on = 1;
      fork
        monitor_axi();
      join_none
    endfunction

    task test_dr11();
      string mode = "stream";
      void'($value$plusargs("mode=%s", mode));
      if (geom.banks != 4) env.fail("needs four banks");
      case (mode)
        "stream": miss_stream(1);
        "clean": miss_stream(0);
        "refetch": refetch_before_b();
        default: env.fail({"unknown mode ", mode});
      endcase
    endtask

    // Memory parallelism. The requirements size the memory side for 150 ns
    // at 18.4 GB/s per port, which is 43 lines in flight (architecture,
    // timing budgets, memory parallelism). With the memory answering after
    // 86 cycles and R carrying one line every two cycles, a saturated port
    // holds 0.5 x 88 = 44 reads open. The stream fails below 90% of the 43,
    // the same floor as the throughput target.
    task miss_stream(bit dirty);
      int latency = arg("latency", 86);
      int sets_used = arg("sets_used", geom.sets);
      int tags = arg("tags", CL2_WAYS + 2);
      longint ramp = arg("ramp", 2000);
      longint window = arg("window", 4000);
      real floor_lines = 0.9 * 43.0;
      longint sets_full = longint'(CL2_WAYS) * sets_used * geom.banks;
      line_t region[$];
      int next[CL2_NCORE];
      longint fills_start;
      bit feeding = 1;
      bit failed = 0;
      longint core_open_sum = 0;
      longint credit_waits = 0;
      longint core_release_sum = 0;

      set_latency(latency, latency);
      stream_knobs();
      env.knobs.capacity = 32;
      env.knobs.max_outstanding = arg("outstanding", 24);
      start_axi_monitor();
      bring_up();

      // Region, banks interleaved line by line
      for (int t = 0; t < tags; t++)
        for (int s = 0; s < sets_used; s++)
          for (int b = 0; b < geom.banks; b++) region.push_back(geom.line_of(b, s, longint'(next_tag + t)));
      next_tag += tags;
      foreach (next[c]) next[c] = c;
      fills_start = fill_count();
      $display("STREAM %s region %0d lines over %0d sets per bank, %0d lines fill those sets, memory latency %0d",
               dirty ? "dirty" : "clean", region.size(), sets_used, sets_full, latency);

      fork
        while (feeding) begin
          foreach (env.agents[c]) begin
            if (env.cycle >= axi_from && env.cycle < axi_to) begin
              core_open_sum += env.agents[c].busy.num();
              core_release_sum += env.agents[c].releasing.num();
              if (env.agents[c].req_queue.size() > 0 && env.agents[c].req_credits == 0) credit_waits++;
            end
            while (env.agents[c].ops.size() < 2) begin
              if (dirty) store(c, region[next[c]], $urandom_range(WORDS - 1));
              else load(c, region[next[c]], $urandom_range(WORDS - 1));
              next[c] = (next[c] + CL2_NCORE) % region.size();
            end
          end
          env.wait_cycles(1);
        end
        begin
          while (fill_count() - fills_start < sets_full) env.wait_cycles(64);
          $display("[%0d] STREAM sets full after %0d fills", env.cycle, fill_count() - fills_start);
          env.wait_cycles(int'(ramp));
          env.apb.write(REG_PERF_CTRL, 32'h2);
          axi_from = env.cycle;
          axi_to = axi_from + window;
          env.wait_cycles(int'(window));
          env.apb.write(REG_PERF_CTRL, 32'h1);
          feeding = 0;
        end
      join
      env.wait_idle();

      // Report per port
      $display("STREAM window of %0d cycles after a ramp of %0d", window, ramp);
      $display("STREAM cores: %0.1f requests open per core (limit %0d), %0.1f WriteBacks awaiting WbAck per core (limit 32), %0.1f%% of core cycles with a request queued and no REQ credit",
               real'(core_open_sum) / real'(window * CL2_NCORE), env.knobs.max_outstanding,
               real'(core_release_sum) / real'(window * CL2_NCORE), percent(credit_waits, window * CL2_NCORE));
      for (int b = 0; b < geom.banks; b++) begin
        bit [31:0] misses, writebacks, full;
        read_reg(REG_PERF_BANK + 12'(b * 'h80 + 8 * 1), misses);
        read_reg(REG_PERF_BANK + 12'(b * 'h80 + 8 * 3), writebacks);
        read_reg(REG_PERF_BANK + 12'(b * 'h80 + 8 * 8), full);
        $display("STREAM bank %0d counters: misses %0d, dirty writebacks %0d, every MSHR busy in %0d cycles (%0.1f%%)", b,
                 misses, writebacks, full, percent(full, window));
      end
      env.apb.write(REG_PERF_CTRL, 32'h0);
      foreach (env.mems[p]) begin
        real mean_open = real'(reads_open_sum[p]) / real'(window);
        real read_rate = real'(window_r_lines[p]) / real'(window);
        real write_rate = real'(window_w_lines[p]) / real'(window);
        real victims = window_ar[p] == 0 ? 0.0 : real'(window_aw[p]) / real'(window_ar[p]);
        $display("STREAM port %0d: reads in flight mean %0.1f max %0d, read lines/cycle %0.3f (ceiling 0.5), write lines/cycle %0.3f, dirty victims per fill %0.2f",
                 p, mean_open, reads_open_max[p], read_rate, write_rate, victims);
        $display("STREAM port %0d: writes in flight mean %0.1f max %0d", p, real'(writes_open_sum[p]) / real'(window),
                 writes_open_max[p]);
        $display("TARGET port %0d reads_in_flight=%0.1f (limit %0.1f, 90%% of 43)", p, mean_open, floor_lines);
        if (dirty && victims < 0.9) begin
          $display("STREAM port %0d: only %0.2f dirty victims per fill, the stream does not evict dirty lines", p,
                   victims);
          failed = 1;
        end
        if (!dirty && window_aw[p] != 0) begin
          $display("STREAM port %0d: %0d memory writes in a clean stream", p, window_aw[p]);
          failed = 1;
        end
        if (mean_open < floor_lines) begin
          $display("STREAM port %0d: %0.1f reads in flight, below %0.1f", p, mean_open, floor_lines);
          failed = 1;
        end
      end

      // Data and directory are checked on a short run as well
      check_no_errors();
      env.check_inclusion("after the stream");
      if (failed)
        env.fail($sformatf("%s streaming misses below the memory parallelism target", dirty ? "dirty" : "clean"));
      env.finish(0);
    endtask

    // WRITE TABLE HAZARD
    // A dirty line leaves the L2, its write gets AW and both W beats, and
    // the B is held. A core then reads the line. Its AR must wait for the
    // B, and the data must be the written data.
    task refetch_case(int bank, int set, int writer, int filler, int reader, int hold);
      line_t la = fresh_line(bank, set);
      line_data_t written;
      int misses = 0;

      // Dirty in the L2 only
      store(writer, la, 3);
      env.wait_idle();
      written = env.agents[writer].contents[la];
      evict(writer, la);
      env.wait_idle();

      // Misses to the set until the line is written back
      held_line = la;
      held_write = null;
      held_b_cycle = -1;
      held_ar_cycle = -1;
      hold_release = 0;
      hold_armed = 1;
      while (held_write == null) begin
        line_t other = fresh_line(bank, set);
        if (misses++ == 3 * CL2_WAYS) env.fail($sformatf("line %h not evicted after %0d misses to its set", la, misses));
        load(filler, other);
        evict(filler, other);
        do env.wait_cycles(1); while (!env.agents[filler].idle() && held_write == null);
      end
      $display("[%0d] DR11 line %h written back after %0d misses to bank %0d set %0d, B held", env.cycle, la, misses,
               bank, set);

      // Read while the B is held
      env.wait_cycles(8);
      load(reader, la, 5);
      env.wait_cycles(hold);
      if (held_ar_cycle >= 0)
        env.fail($sformatf("AR for %h at cycle %0d while its write awaits B", la, held_ar_cycle));
      if (!env.agents[reader].busy.exists(la)) env.fail($sformatf("read of %h answered while its write awaits B", la));
      hold_release = 1;
      env.wait_idle();
      hold_armed = 0;

      $display("DR11 line %h: B at cycle %0d, first ARVALID at cycle %0d", la, held_b_cycle, held_ar_cycle);
      if (held_b_cycle < 0) env.fail($sformatf("no B seen for %h", la));
      if (held_ar_cycle < 0) env.fail($sformatf("no fill read of %h after its writeback", la));
      if (held_ar_cycle <= held_b_cycle)
        env.fail($sformatf("AR for %h at cycle %0d, its B at %0d", la, held_ar_cycle, held_b_cycle));
      if (env.agents[reader].get_state(la) == MESI_I) env.fail($sformatf("core %0d does not hold %h", reader, la));
      else if (env.agents[reader].contents[la] != written)
        env.fail($sformatf("core %0d read %h as %h, written %h", reader, la, env.agents[reader].contents[la], written));
      evict(reader, la);
      env.wait_idle();
    endtask

    task refetch_before_b();
      int hold = arg("hold", 400);
      set_latency(86, 86);
      start_axi_monitor();
      bring_up();
      for (int b = 0; b < geom.banks; b++) refetch_case(b, 7 + 11 * b, b, (b + 3) % CL2_NCORE, (b + 5) % CL2_NCORE, hold);
      env.finish();
    endtask

    // I/O READ STREAM
    // One-line I/O reads of lines no cache holds, spread over the four banks
    // and over every ARID, with the memory answering after 86 cycles. A read
    // is in flight from its AR handshake at the I/O port to its last R beat.
    // The window opens ramp cycles after the first read is queued, and reads
    // keep coming until it closes. The floor is the memory-side one, because
    // the port must keep that many misses open to carry a stream at that
    // latency.
    task test_io_stream();
      int latency = arg("latency", 86);
      int ids = arg("ids", 64);
      longint ramp = arg("ramp", 1000);
      longint window = arg("window", 4000);
      int count = arg("reads", int'(ramp + window));
      real floor_lines = 0.9 * 43.0;
      line_t lines[$];
      longint from, to;
      longint open_sum = 0;
      int open_low = 1 << 30;
      int open_high = 0;
      int finished_before, finished_after, issued, finished, most_open;
      longint held;
      longint fills_start;
      real mean_open;

      if (geom.banks != 4) env.fail("needs four banks");
      if (io_load == null || !env.build.has_io) env.fail("the build has no I/O-coherent port");
      set_latency(latency, latency);
      bring_up();
      for (int i = 0; i < count; i++) lines.push_back(fresh_line(i % geom.banks, (i / geom.banks * 37) % geom.sets));
      $display("IO_STREAM up to %0d one-line reads over %0d banks and %0d ARIDs, memory latency %0d cycles", count,
               geom.banks, ids, latency);

      fills_start = fill_count();
      from = env.cycle + ramp;
      to = from + window;
      fork
        io_load.run_lines(lines, to, ids);
        begin
          env.wait_cycles(int'(from - env.cycle));
          io_load.port_stats(most_open, held, issued, finished_before);
          while (env.cycle < to) begin
            int open = io_load.reads_in_flight();
            open_sum += open;
            if (open < open_low) open_low = open;
            if (open > open_high) open_high = open;
            env.wait_cycles(1);
          end
          io_load.port_stats(most_open, held, issued, finished_after);
        end
      join
      if (issued >= count) env.fail($sformatf("the stream ran out of its %0d reads before the window closed", count));
      env.wait_idle();
      io_load.port_stats(most_open, held, issued, finished);

      mean_open = real'(open_sum) / real'(window);
      $display("IO_STREAM window [%0d, %0d) after a ramp of %0d cycles", from, to, ramp);
      $display("IO_STREAM reads in flight mean %0.1f, low %0d, high %0d; %0.3f reads finished per cycle (ceiling 0.5)",
               mean_open, open_low, open_high, real'(finished_after - finished_before) / real'(window));
      $display("IO_STREAM %0d reads issued, %0d finished, ARVALID waited for ARREADY in %0d cycles", issued, finished,
               held);
      $display("TARGET io_stream reads_in_flight=%0.1f (limit %0.1f, 90%% of 43)", mean_open, floor_lines);
      if (finished != issued) env.fail($sformatf("%0d of %0d I/O reads finished", finished, issued));
      if (fill_count() - fills_start < issued)
        env.fail($sformatf("%0d fills for %0d I/O reads of lines no cache holds", fill_count() - fills_start, issued));
      check_no_errors();
      if (mean_open < floor_lines)
        env.fail($sformatf("%0.1f I/O reads in flight, below %0.1f", mean_open, floor_lines));
      env.finish();
    endtask
