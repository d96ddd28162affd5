    // UNSUPPORTED AMO AND A READ OF ITS LINE
    // Core 1 sends an AMO to a line no cache holds and core 2 a ReadShared
    // of the same line gap cycles later, over gaps of 0 to 6 and many
    // lines. The AMO must be answered UNSUPP with no snoop and no fill, and
    // the read must complete with the model's data within bound cycles.
    // The watchdog is moved to each case, so a lost read ends the test in
    // cycles, not in wall-clock time.
    task test_amo_unsupp_race();
      int lines_per_gap = arg("lines", 16);
      int bound = arg("bound", 2000);
      longint watchdog = env.watchdog;
      int spacing[int];
      int worst = 0;
      int cases = 0;
      set_latency(4, 30);
      bring_up();
      if (env.build.has_atomics) fail("the build has far atomics, UNSUPP cannot be expected");
      for (int gap = 0; gap <= 6; gap++)
        for (int round = 0; round < lines_per_gap; round++) begin
          int index = gap * lines_per_gap + round;
          line_t la = fresh_line(index % geom.banks, (index / geom.banks) % geom.sets);
          int word = $urandom_range(WORDS - 1);
          bit size = $urandom_range(1);
          int offset = word * 8 + (size ? 0 : 4 * $urandom_range(1));
          longint fills_before = fills();
          longint start;
          cl2_amo_call call;
          cl2_l1_request read;
          string what;

          // AMO, then the read gap cycles later
          snoops.delete();
          env.watchdog = env.cycle + 4 * bound;
          amo(1, la, 4'($urandom_range(8)), size, offset, random_operand(index), call);
          env.wait_cycles(gap);
          env.agents[2].send_request(l1_op(OP_LOAD, la, word), CL2_REQ_READ_SHARED);
          read = env.agents[2].busy[la];
          start = env.cycle;
          what = $sformatf("gap %0d line %h bank %0d", gap, la, geom.bank_of(la));

          // Both answered within the bound
          while (!call.done || read.first_beat_cycle < 0 || !env.agents[1].idle() || !env.agents[2].idle()) begin
            env.wait_cycles(1);
            if (env.cycle - start > bound)
              fail($sformatf("%s: AMO sent at %0d %s, ReadShared sent at %0d %s after %0d cycles", what,
                             call.entry.req_cycle, call.done ? "answered" : "not answered", read.req_cycle,
                             read.first_beat_cycle < 0 ? "not answered" : "answered", bound));
          end

          // UNSUPP without a snoop or a fill, one good grant for the read
          what = $sformatf("%s, REQs at %0d and %0d", what, call.entry.req_cycle, read.req_cycle);
          expect_call(call, CL2_STATUS_UNSUPP, what);
          if (last(2, la).rsp_status != CL2_STATUS_OKAY)
            fail($sformatf("%s: ReadShared answered with status %0d", what, read.rsp_status));
          if (snoops_to(la) != 0) fail($sformatf("%s: %0d snoops for the line", what, snoops_to(la)));
          if (fills() - fills_before != 1) fail($sformatf("%s: %0d fills, one expected", what, fills() - fills_before));
          spacing[int'(read.req_cycle - call.entry.req_cycle)]++;
          if (read.first_beat_cycle - read.req_cycle > worst) worst = int'(read.first_beat_cycle - read.req_cycle);
          evict_all();
          cases++;
        end
      env.watchdog = watchdog;
      foreach (spacing[s]) $display("AMO_UNSUPP_RACE REQ spacing %0d: %0d cases", s, spacing[s]);
      for (int s = 0; s <= 6; s++) if (!spacing.exists(s)) fail($sformatf("no case with the ReadShared %0d cycles after the AMO", s));
      $display("AMO_UNSUPP_RACE %0d cases, longest ReadShared %0d cycles", cases, worst);
      expect_no_log("after the races");
      env.finish();
    endtask

    // FILL ERROR UNDER A ONE-WAY MASK
    // The core may allocate one way of the set. Its first miss holds that
    // way and gets SLVERR on its fill, and a second miss of the same core to
    // another line of the set arrives offset cycles from the first R beat.
    // The first must get BUS_ERR and the second must take the released way
    // and complete with good data. In every fourth round the fill succeeds,
    // and the second miss must then evict the first line from that way.
    task test_mask_fill_error();
      int from = arg("from", -20);
      int to = arg("to", 10);
      int latency = arg("latency", 40);
      int bound = arg("bound", 2000);
      longint watchdog = env.watchdog;
      int realized[int];
      int index = 0;
      set_latency(latency, latency);
      bring_up();
      for (int offset = from; offset <= to; offset++)
        for (int pattern = 0; pattern < 4; pattern++) begin
          int core = index % CL2_NCORE;
          int bank = index % geom.banks;
          int set = (index / geom.banks) % geom.sets;
          int way = (index / (geom.banks * geom.sets)) % 16;
          line_t first = fresh_line(bank, set);
          line_t second = fresh_line(bank, set);
          int word = $urandom_range(WORDS - 1);
          longint start;
          longint due;
          cl2_axi_read fill;
          cl2_l1_request missed, waiting;
          string what = $sformatf("offset %0d pattern %0d core %0d lines %h and %h bank %0d set %0d way %0d", offset,
                                  pattern, core, first, second, bank, set, way);

          env.apb.write(REG_PART_MASK_CORE + 12'(4 * core), 32'(1) << way);
          clear_errors();
          env.watchdog = env.cycle + 4 * bound;
          start = env.cycle;

          // First miss, its fill failed on beat 0, beat 1, both or neither
          load(core, first, word);
          do begin
            env.wait_cycles(1);
            fill = pending_fill(first);
            if (env.cycle - start > bound) fail({what, ": no fill for the first miss"});
          end while (fill == null);
          if (pattern == 0 || pattern == 2) fill.resp[0] = AXI_SLVERR;
          if (pattern == 1 || pattern == 2) fill.resp[1] = AXI_SLVERR;
          missed = env.agents[core].busy[first];
          due = fill.due;
          if (due + offset <= env.cycle) fail($sformatf("%s: fill due at %0d, too early for the offset", what, due));

          // Second miss, timed against the first R beat
          env.wait_cycles(int'(due + offset - env.cycle - 1));
          env.agents[core].send_request(l1_op(OP_LOAD, second, word), CL2_REQ_READ_SHARED);
          waiting = env.agents[core].busy[second];
          while (missed.first_beat_cycle < 0 || waiting.first_beat_cycle < 0 || !env.agents[core].idle()) begin
            env.wait_cycles(1);
            if (env.cycle - start > bound)
              fail($sformatf("%s: first miss %s, second miss sent at %0d %s after %0d cycles, first R beat at %0d", what,
                             missed.first_beat_cycle < 0 ? "not answered" : "answered", waiting.req_cycle,
                             waiting.first_beat_cycle < 0 ? "not answered" : "answered", bound, fill.first_r_cycle));
          end
          env.wait_idle();
          begin
            cl2_axi_read refill = completed_fill(second);
            what = $sformatf("%s, second REQ at %0d, first R beat at %0d, second AR at %0d", what, waiting.req_cycle,
                             fill.first_r_cycle, refill == null ? -1 : refill.ar_cycle);
          end

          // BUS_ERR for the first, good data in the masked way for the second
          if (!(missed.rsp_opcode inside {CL2_RSP_DATA_SHARED, CL2_RSP_DATA_UNIQUE}) ||
              missed.rsp_status != (pattern == 3 ? CL2_STATUS_OKAY : CL2_STATUS_BUS_ERR))
            fail($sformatf("%s: first miss answered %s status %0d", what, cl2_ref_model::rsp_name(missed.rsp_opcode),
                           missed.rsp_status));
          if (waiting.rsp_status != CL2_STATUS_OKAY)
            fail($sformatf("%s: second miss answered status %0d", what, waiting.rsp_status));
          if (env.agents[core].get_state(second) == MESI_I) fail({what, ": second line not installed in the L1"});
          if (ecc.way_of(second) != way) fail($sformatf("%s: second line in way %0d", what, ecc.way_of(second)));
          if (ecc.way_of(first) != -1) fail($sformatf("%s: first line still in way %0d", what, ecc.way_of(first)));
          if (env.agents[core].get_state(first) != MESI_I) fail({what, ": first line still in the L1"});
          if (pattern == 3) expect_no_log(what);
          else begin
            expect_log(what, LOG_FILL_BUS, first);
            expect_counts(what, 0, 0, 1);
          end
          realized[int'(waiting.req_cycle - fill.first_r_cycle)]++;
          $display("[%0d] MASK_FILL_ERROR %s, first answered at %0d, second at %0d", env.cycle, what,
                   missed.first_beat_cycle, waiting.first_beat_cycle);

          env.apb.write(REG_PART_MASK_CORE + 12'(4 * core), 0);
          evict_all();
          index++;
        end
      env.watchdog = watchdog;
      foreach (realized[r]) $display("MASK_FILL_ERROR second REQ %0d cycles from the first R beat: %0d cases", r,
                                     realized[r]);
      // The ends of the sweep can land one cycle out, so only the inside is required
      for (int r = from + 1; r < to; r++)
        if (!realized.exists(r)) fail($sformatf("no case with the second REQ %0d cycles from the first R beat", r));
      clear_errors();
      env.finish();
    endtask

    // LOADED HIT WITH I/O TRAFFIC OR A FLUSH
    // The loaded-hit stream of eight cores on bank 0, with either the I/O
    // master reading and writing the stream's lines or a full flush walking
    // the banks. A grant counts as a hit when no fill of its line was in
    // flight between its REQ and its first beat.
    cl2_top_tests_pkg::cl2_top_tests streams;
    longint memory_writes_of[line_t][$];  // AW cycles on the memory ports

    function bit filled_between(line_t la, longint from, longint to);
      cl2_axi_memory mem = env.mems[geom.port_of(la)];
      foreach (mem.completed[i])
        if (mem.completed[i].line == la && mem.completed[i].ar_cycle <= to && mem.completed[i].last_r_cycle >= from)
          return 1;
      foreach (mem.reads[i]) if (mem.reads[i].line == la && mem.reads[i].ar_cycle <= to) return 1;
      if (mem.current != null && mem.current.line == la && mem.current.ar_cycle <= to) return 1;
      return 0;
    endfunction

    task stream_setup(ref line_t pool[$]);
      streams = new(env);
      set_latency(2, 10);
      streams.stream_knobs();
      streams.start_monitor();
      streams.trail_on = 1;
      bring_up();
      for (int i = 0; i < arg("lines", 128); i++) pool.push_back(fresh_line(0, (i * 5) % geom.sets));
      streams.warm_up(pool);
    endtask

    // Work on a hit's line seen at the ports from its REQ to its first beat
    function void index_memory_writes();
      memory_writes_of.delete();
      foreach (streams.trail[i])
        if (streams.trail[i].kind == cl2_top_tests_pkg::cl2_top_tests::TR_MEM_AW)
          memory_writes_of[streams.trail[i].first].push_back(streams.trail[i].cycle);
    endfunction

    function bit met_line_work(line_t la, longint from, longint to);
      if (streams.snooped_between(la, from, to)) return 1;
      if (memory_writes_of.exists(la))
        foreach (memory_writes_of[la][i]) if (memory_writes_of[la][i] >= from && memory_writes_of[la][i] <= to) return 1;
      return 0;
    endfunction

    // Hits in [from, to). With split set, hits that met a snoop or memory
    // write of their line are held to +met_bound (96 unless told) and the
    // others to 96. Otherwise every hit is held to 96. Hits over their bound
    // fail the test only in env.finish(), after its end checks.
    function void check_hits(string tag, longint from, longint to, bit split, output int plain, output int met);
      cl2_l1_request grants[$];
      int grant_core[$];
      int met_bound = split ? arg("met_bound", 96) : 96;
      int worst_plain = 0, worst_met = 0;
      int worst_plain_index = -1, worst_met_index = -1;
      int over_plain = 0, over_met = 0;
      int misses = 0;
      longint sum = 0;
      string plain_name = "";
      if (split) plain_name = " without line work";
      plain = 0;
      met = 0;
      index_memory_writes();
      streams.stream_grants(from, to, grants, grant_core);
      foreach (grants[i]) begin
        int latency = int'(grants[i].first_beat_cycle - grants[i].req_cycle);
        line_t la = grants[i].req.line;
        if (filled_between(la, grants[i].req_cycle, grants[i].first_beat_cycle)) begin
          misses++;
          continue;
        end
        sum += latency;
        if (split && met_line_work(la, grants[i].req_cycle, grants[i].first_beat_cycle)) begin
          met++;
          if (latency > met_bound) over_met++;
          if (latency > worst_met) begin
            worst_met = latency;
            worst_met_index = i;
          end
        end else begin
          plain++;
          if (latency > 96) over_plain++;
          if (latency > worst_plain) begin
            worst_plain = latency;
            worst_plain_index = i;
          end
        end
      end

      $display("%s %0d hits, %0d misses, in %0d cycles", tag, plain + met, misses, to - from);
      if (split) begin
        $display("%s %0d hits met no snoop or memory write of their line, %0d met one", tag, plain, met);
        $display("%s maximum core hit %0d cycles without line work (limit 96), %0d with it (limit %0d)", tag,
                 worst_plain, worst_met, met_bound);
        $display("%s hits over their limit: %0d without line work, %0d with it", tag, over_plain, over_met);
        $display("TARGET %s max=%0d (limit 96) met_max=%0d (limit %0d) average=%0.1f hits=%0d met=%0d", tag, worst_plain,
                 worst_met, met_bound, plain + met == 0 ? 0.0 : real'(sum) / (plain + met), plain + met, met);
      end else begin
        $display("%s maximum core hit %0d cycles (limit 96), %0d hits over it", tag, worst_plain, over_plain);
        $display("TARGET %s max=%0d (limit 96) average=%0.1f hits=%0d", tag, worst_plain,
                 plain == 0 ? 0.0 : real'(sum) / plain, plain);
      end
      if (worst_plain_index >= 0)
        $display("%s worst core hit%s: core %0d %h REQ at %0d, first beat at %0d (%0d cycles)", tag, plain_name,
                 grant_core[worst_plain_index], grants[worst_plain_index].req.line,
                 grants[worst_plain_index].req_cycle, grants[worst_plain_index].first_beat_cycle, worst_plain);
      if (worst_met_index >= 0)
        $display("%s worst core hit with line work: core %0d %h REQ at %0d, first beat at %0d (%0d cycles)", tag,
                 grant_core[worst_met_index], grants[worst_met_index].req.line, grants[worst_met_index].req_cycle,
                 grants[worst_met_index].first_beat_cycle, worst_met);
      if (worst_plain > 96)
        streams.print_trail(tag, grants[worst_plain_index], grant_core[worst_plain_index]);
      if (worst_met > met_bound)
        streams.print_trail({tag, " with line work"}, grants[worst_met_index], grant_core[worst_met_index]);

      if (plain + met == 0) fail("no hits in the window");
      if (over_plain > 0)
        env.fail_at_end($sformatf("loaded hits over 96 cycles%s: %0d of %0d, longest %0d %s", plain_name, over_plain,
                                  plain, worst_plain,
                                  hit_text(grants[worst_plain_index], grant_core[worst_plain_index])));
      if (over_met > 0)
        env.fail_at_end($sformatf("loaded hits over %0d cycles with line work: %0d of %0d, longest %0d %s", met_bound,
                                  over_met, met, worst_met,
                                  hit_text(grants[worst_met_index], grant_core[worst_met_index])));
    endfunction

    function string hit_text(cl2_l1_request grant, int core);
      return $sformatf("(core %0d %h REQ at %0d)", core, grant.req.line, grant.req_cycle);
    endfunction

    // I/O reads and writes of pool lines, ARVALID and AWVALID held high and
    // as many bursts open as the port accepts. Reads are one line from
    // either half, and writes alternate full and partial lines.
    task automatic io_mixed_stream(line_t pool[$], longint stop, int ids, bit reads, ref cl2_io_xfer sent[$]);
      int writes_sent = 0;
      int reads_sent = 0;
      io.max_writes = 1 << 30;
      io.max_reads = 1 << 30;
      io.valid_gap_pct = 0;
      io.b_ready_pct = 100;
      io.r_ready_pct = 100;
      io.w_early_pct = 0;
      while (env.cycle < stop) begin
        while (io.aw_queue.size() < 4) begin
          line_t la = pool[$urandom_range(pool.size() - 1)];
          bit [5:0] id = 6'(32 + writes_sent % ids);
          cl2_io_xfer xfer;
          if (writes_sent % 2 == 0) begin
            xfer = io_burst(1, {la, 6'b0}, 2, 5, AXI_INCR, id);
            foreach (xfer.strb[n]) xfer.strb[n] = '1;
          end else begin
            bit half = $urandom_range(1);
            bit [31:0] mask = $urandom();
            xfer = io_burst(1, {la, half, 5'b0}, 1, 5, AXI_INCR, id);
            if (mask == 0 || mask == '1) mask = 32'h00FF_0F0F;
            xfer.strb[0] = mask;
          end
          io.push(xfer);
          sent.push_back(xfer);
          writes_sent++;
        end
        while (reads && io.ar_queue.size() < 4) begin
          line_t la = pool[$urandom_range(pool.size() - 1)];
          bit half = $urandom_range(1);
          cl2_io_xfer xfer = io_burst(0, {la, half, 5'b0}, 2, 5, half ? AXI_WRAP : AXI_INCR, 6'(reads_sent % ids));
          io.push(xfer);
          sent.push_back(xfer);
          reads_sent++;
        end
        env.wait_cycles(1);
      end
    endtask

    // First cycle of ARVALID or AWVALID to the first R beat or the B
    function int io_latency(cl2_io_xfer xfer);
      longint answer = xfer.write ? xfer.finished : xfer.first_beat;
      if (answer < 0) return 1 << 30;
      return int'(answer - xfer.offered);
    endfunction

    function string io_times(cl2_io_xfer xfer);
      if (xfer.write)
        return $sformatf("write id %0d %h, AWVALID first high at %0d, AW taken at %0d, B at %0d (%0d cycles)", xfer.id,
                         xfer.addr, xfer.offered, xfer.addressed, xfer.finished, io_latency(xfer));
      return $sformatf("read id %0d %h, ARVALID first high at %0d, AR taken at %0d, first R beat at %0d (%0d cycles)",
                       xfer.id, xfer.addr, xfer.offered, xfer.addressed, xfer.first_beat, io_latency(xfer));
    endfunction

    function cl2_l1_request io_as_hit(cl2_io_xfer xfer);
      cl2_l1_request entry = new();
      entry.req = new();
      entry.req.line = line_t'(xfer.addr >> 6);
      entry.req_cycle = xfer.offered;
      entry.first_beat_cycle = xfer.offered + io_latency(xfer);
      return entry;
    endfunction

    task test_loaded_hit_io_write();
      line_t pool[$];
      cl2_io_xfer sent[$];
      cl2_io_xfer worst_xfer[2];
      longint ramp = arg("ramp", 400);
      longint window = arg("window", 4000);
      longint t0, t1, fills_before, fills_in_window;
      int counts[2], worst[2], over[2], full = 0, partial = 0, plain, met;
      longint sums[2];
      string kinds[2] = '{"read", "write"};
      io_setup();
      if (!env.build.has_io) fail("the build has no I/O-coherent port");
      stream_setup(pool);
      t0 = env.cycle + ramp;
      t1 = t0 + window;
      fork
        streams.hit_stream(pool, ramp + window + 200, 1);
        io_mixed_stream(pool, t1 + 200, arg("io_ids", 16), arg("io_reads", 1), sent);
        begin
          env.wait_cycles(int'(t0 - env.cycle));
          fills_before = fills();
          env.wait_cycles(int'(t1 - env.cycle));
          fills_in_window = fills() - fills_before;
        end
      join
      env.wait_idle();

      foreach (sent[i]) begin
        int latency;
        if (sent[i].offered < t0 || sent[i].offered >= t1) continue;
        latency = io_latency(sent[i]);
        counts[sent[i].write]++;
        sums[sent[i].write] += latency;
        if (latency > 96) over[sent[i].write]++;
        if (sent[i].write && sent[i].len == 1) full++;
        else if (sent[i].write) partial++;
        if (worst_xfer[sent[i].write] == null || latency > worst[sent[i].write]) begin
          worst[sent[i].write] = latency;
          worst_xfer[sent[i].write] = sent[i];
        end
      end
      $display("LOADED_HIT_IO_WRITE I/O bursts first offered in the window: %0d reads, %0d writes (%0d full-line, %0d partial)",
               counts[0], counts[1], full, partial);
      foreach (kinds[k])
        if (worst_xfer[k] != null) begin
          $display("LOADED_HIT_IO_WRITE maximum I/O %s %0d cycles (limit 96), average %0.1f over %0d, %0d above 96",
                   kinds[k], worst[k], real'(sums[k]) / counts[k], counts[k], over[k]);
          $display("LOADED_HIT_IO_WRITE worst I/O %s: %s", kinds[k], io_times(worst_xfer[k]));
          $display("TARGET loaded_hit_io_write_%0ss max=%0d (limit 96) count=%0d", kinds[k], worst[k], counts[k]);
          if (worst[k] > 96) streams.print_trail($sformatf("loaded_hit_io_write I/O %s", kinds[k]),
                                                 io_as_hit(worst_xfer[k]), -1);
        end
      io.report();
      model.io_report();

      // Window, core hits and I/O bursts
      if (full == 0 || partial == 0) fail("the window holds no full-line or no partial I/O write");
      if (arg("io_reads", 1) && counts[0] == 0) fail("no I/O read in the window");
      if (fills_in_window != 0) fail($sformatf("%0d fills in a stream of hits", fills_in_window));
      check_hits("loaded_hit_io_write", t0, t1, 0, plain, met);
      foreach (kinds[k])
        if (over[k] > 0)
          env.fail_at_end($sformatf("I/O %0ss over 96 cycles: %0d of %0d, longest %s", kinds[k], over[k], counts[k],
                                    io_times(worst_xfer[k])));
      env.finish();
    endtask

    task test_loaded_hit_flush();
      line_t pool[$];
      longint ramp = arg("ramp", 400);
      longint flush_from, flush_to;
      int plain, met;
      stream_setup(pool);
      env.apb.write(REG_INT_ENABLE, INT_FLUSH_DONE);
      flush_watch = 1;
      flush_started = 0;
      flush_checked = 0;
      fork
        begin
          fork
            streams.hit_stream(pool, longint'(1) << 40, 1);
            begin
              env.wait_cycles(int'(ramp));
              flush_from = env.cycle;
              for (int round = 0; round < arg("flushes", 1); round++) begin
                flush_started = 0;
                flush_checked = 0;
                run_flush($sformatf("flush %0d under loaded hits", round), arg("flush_limit", 400000));
                if (!flush_checked) fail($sformatf("irq did not rise at the end of flush %0d", round));
              end
              flush_to = env.cycle;
            end
          join_any
          disable fork;
        end
      join
      env.wait_idle();
      flush_watch = 0;
      $display("LOADED_HIT_FLUSH %0d flushes from %0d to %0d, %0d lines checked against memory", arg("flushes", 1),
               flush_from, flush_to, flush_lines_checked);
      end_report("flush");
      check_hits("loaded_hit_flush", flush_from, flush_to, 1, plain, met);
      env.finish();
    endtask
