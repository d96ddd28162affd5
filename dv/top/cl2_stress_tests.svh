    // STRESS TRAFFIC
    // Every unit is busy at once: cores with AMOs, the I/O port, the
    // prefetcher, the scrubber, bit flips in the data array, memory errors
    // and backpressure on every channel, with a reset in the second of three
    // rounds. Each test raises the rate of one corner case.
    class cl2_stress_profile;
      int lines = 64;  // shared by the cores and the I/O port
      int private_lines = 32;  // cores only, where double-bit errors go
      int sets_used = 4;
      int hot_lines = 0;  // extra lines in bank 0 set 0
      int ops = 500;  // per core and round
      int store_pct = 35;
      int evict_pct = 8;
      int amo_pct = 5;
      int evict_permille = 4;
      int drop_on_shared_pct = 20;
      int capacity = 6;
      int max_outstanding = 4;
      int min_latency = 2;
      int max_latency = 86;
      int io_gap = 12;  // cycles between I/O bursts, at most
      int io_write_pct = 50;
      int io_partial_pct = 30;
      int single_gap = 300;  // cycles between single-bit flips, at most
      int double_gap = 0;  // cycles between double-bit flips on dirty lines, 0 for none
      bit [15:0] core_mask = 16'h0000;
    endclass

    cl2_stress_profile stress;
    line_t stress_shared[$];
    line_t stress_private[$];
    line_data_t stress_bad[line_t];  // double-bit lines with their data as read
    longint stress_gone_since[line_t];
    int stress_singles;
    int stress_doubles;
    int stress_bad_written;  // double-bit lines that reached memory
    int stress_bad_logged;  // of those, the ones written since the last reset
    int stress_io_sent;

    task run_stress(string name);
      stress = new();
      case (name)
        "stress_wb_snoop": begin
          stress.lines = 24;
          stress.sets_used = 2;
          stress.store_pct = 50;
          stress.evict_pct = 15;
          stress.evict_permille = 12;
          stress.drop_on_shared_pct = 0;
        end
        "stress_upgrade_backinv": begin
          stress.lines = 24;
          stress.private_lines = 16;
          stress.store_pct = 25;
          stress.evict_pct = 2;
          stress.drop_on_shared_pct = 0;
          stress.core_mask = 16'h0001;
        end
        "stress_io_partial": begin
          stress.lines = 32;
          stress.store_pct = 50;
          stress.io_gap = 4;
          stress.io_write_pct = 80;
          stress.io_partial_pct = 80;
        end
        "stress_amo_owned": begin
          stress.lines = 32;
          stress.store_pct = 40;
          stress.amo_pct = 20;
          stress.evict_pct = 4;
        end
        "stress_pinned_set": begin
          stress.lines = 32;
          stress.hot_lines = 40;
          stress.min_latency = 60;
          stress.capacity = 8;
          stress.ops = 300;
        end
        "stress_ecc_victim": begin
          stress.lines = 32;
          stress.private_lines = 96;
          stress.store_pct = 50;
          stress.single_gap = 150;
          stress.double_gap = 120;
        end
        default: fail({"unknown stress test ", name});
      endcase
      test_stress();
    endtask

    // SETUP
    function void stress_knobs();
      set_latency(stress.min_latency, stress.max_latency);
      env.knobs.capacity = stress.capacity;
      env.knobs.max_outstanding = stress.max_outstanding;
      env.knobs.evict_permille = stress.evict_permille;
      env.knobs.drop_on_shared_pct = stress.drop_on_shared_pct;
      env.knobs.snp_credits = 1;
      env.knobs.rsp_credits = 1;
      env.knobs.credit_delay = 6;
      env.knobs.ack_delay = 10;
      env.knobs.snoop_delay = 5;
      env.knobs.req_pct = 60;
      env.knobs.srsp_pct = 50;
      foreach (env.mems[p]) begin
        env.mems[p].ar_ready_pct = 40;
        env.mems[p].aw_ready_pct = 40;
        env.mems[p].w_ready_pct = 50;
        env.mems[p].r_gap_pct = 30;
        env.mems[p].fill_error_pct = 4;
        env.mems[p].write_error_pct = 4;
      end
      io_setup();
      io.valid_gap_pct = 40;
      io.r_ready_pct = 50;
      io.b_ready_pct = 50;
      io.w_early_pct = 20;
      io_gen.illegal_pct = 2;
      io_gen.max_beats = 4;
      io_gen.partial_pct = stress.io_partial_pct;
    endfunction

    // Registers are lost in a reset, so this runs after every one
    task stress_registers();
      env.apb.write(REG_INT_ENABLE, 32'h1F);
      for (int c = 0; c < CL2_NCORE; c++) begin
        env.apb.write(REG_PF_CTRL + 12'(4 * c), pf_ctrl(1, $urandom_range(4, 1), $urandom_range(4, 1)));
        env.apb.write(REG_PART_MASK_CORE + 12'(4 * c), {16'h0, stress.core_mask});
      end
      env.apb.write(REG_PF_THRESHOLD, 8);
      env.apb.write(REG_SCRUB_INTERVAL, 64);
    endtask

    function void stress_pools();
      bit taken[line_t];
      stress_shared.delete();
      stress_private.delete();
      while (stress_shared.size() < stress.lines + stress.hot_lines) begin
        bit hot = stress_shared.size() < stress.hot_lines;
        line_t la = fresh_line(hot ? 0 : $urandom_range(geom.banks - 1), hot ? 0 : $urandom_range(stress.sets_used - 1));
        taken[la] = 1;
        stress_shared.push_back(la);
      end
      while (stress_private.size() < stress.private_lines) begin
        line_t la = fresh_line($urandom_range(geom.banks - 1), $urandom_range(stress.sets_used - 1));
        if (taken.exists(la)) continue;
        stress_private.push_back(la);
      end
    endfunction

    // I/O BURSTS
    function bit io_xfer_touches(cl2_io_xfer xfer, line_t la);
      for (int n = 0; n < xfer.count(); n++) if (line_t'(xfer.beat_addr(n) >> 6) == la) return 1;
      return 0;
    endfunction

    function bit io_touches(line_t la);
      foreach (io.aw_queue[i]) if (io_xfer_touches(io.aw_queue[i], la)) return 1;
      foreach (io.ar_queue[i]) if (io_xfer_touches(io.ar_queue[i], la)) return 1;
      foreach (io.w_order[i]) if (io_xfer_touches(io.w_order[i], la)) return 1;
      foreach (io.writes_open[i]) if (io_xfer_touches(io.writes_open[i], la)) return 1;
      foreach (io.reads_open[i]) if (io_xfer_touches(io.reads_open[i], la)) return 1;
      if (io.aw_now != null && io_xfer_touches(io.aw_now, la)) return 1;
      if (io.ar_now != null && io_xfer_touches(io.ar_now, la)) return 1;
      return 0;
    endfunction

    // A burst that would touch a double-bit line is not sent, because the
    // I/O side of the model takes no ECC_ERR for it.
    task stress_io_traffic();
      forever begin
        bit write = $urandom_range(99) < stress.io_write_pct;
        line_t la = stress_shared[$urandom_range(stress_shared.size() - 1)];
        cl2_io_xfer xfer = io_gen.make(write, la, 6'($urandom_range(3) + (write ? 32 : 0)));
        bit clear = 1;
        foreach (stress_bad[bad]) if (io_xfer_touches(xfer, bad)) clear = 0;
        if (clear && io.aw_queue.size() + io.ar_queue.size() < 8) begin
          io.push(xfer);
          stress_io_sent++;
        end
        env.wait_cycles(1 + $urandom_range(stress.io_gap));
      end
    endtask

    // BIT FLIPS
    // A line qualifies when nothing is in flight for it or for any other
    // line of its set, so no bank holds a copy of its row that it could
    // write back over the flip.
    function bit set_quiet(line_t la);
      int bank = geom.bank_of(la);
      int set = geom.set_of(la);
      if (!quiet(la) || io_touches(la)) return 0;
      foreach (env.agents[c]) begin
        if (env.agents[c].get_state(la) != MESI_I) return 0;
        foreach (env.agents[c].busy[other])
          if (geom.bank_of(other) == bank && geom.set_of(other) == set && env.agents[c].get_state(other) == MESI_I)
            return 0;
      end
      foreach (env.mems[p]) begin
        foreach (env.mems[p].reads[i])
          if (geom.bank_of(env.mems[p].reads[i].line) == bank && geom.set_of(env.mems[p].reads[i].line) == set)
            return 0;
        foreach (env.mems[p].writes[i])
          if (geom.bank_of(env.mems[p].writes[i].line) == bank && geom.set_of(env.mems[p].writes[i].line) == set)
            return 0;
      end
      return 1;
    endfunction

    function bit flip_single(line_t la);
      int way = ecc.way_of(la);
      int word = $urandom_range(WORDS - 1);
      if (way < 0 || stress_bad.exists(la) || ecc.stored_syndrome(la, way, word) != 0) return 0;
      ecc.flip(la, way, word, random_position($urandom_range(1)));
      stress_singles++;
      return 1;
    endfunction

    // A dirty line that only the L2 holds, with a clean row
    function bit double_ready(line_t la);
      int way = ecc.way_of(la);
      if (way < 0 || stress_bad.exists(la) || !row_is_clean(la, way)) return 0;
      return model.memory_value(la) != model.latest(la) && set_quiet(la);
    endfunction

    // Two bits of one word. From here on the line is what the array reads,
    // which is what memory must receive when the line is evicted.
    function void flip_double(line_t la);
      int way = ecc.way_of(la);
      int word = $urandom_range(WORDS - 1);
      int first = $urandom_range(70);
      ecc.flip(la, way, word, first);
      ecc.flip(la, way, word, $urandom_range(71, first + 1));
      stress_bad[la] = ecc.stored_data(la, way);
      model.line(la).latest = stress_bad[la];
      model.ecc_bad[la] = 1;
      stress_doubles++;
    endfunction

    function bit write_pending(line_t la);
      foreach (env.mems[p]) begin
        cl2_axi_memory mem = env.mems[p];
        foreach (mem.writes[i]) if (mem.writes[i].line == la) return 1;
        foreach (mem.responses[i]) if (mem.responses[i].line == la) return 1;
        if (mem.b_current != null && mem.b_current.line == la) return 1;
      end
      return 0;
    endfunction

    // A double-bit line whose row is gone or rewritten must reach memory as
    // read. A victim can wait for its AW with its tag already invalid, so the
    // write is given time while traffic runs, and none once all is idle. The
    // ECC_ERR allowance ends with the write, so a later fill is checked in
    // full.
    function void stress_retire_bad(bit settled);
      line_t gone[$];
      foreach (stress_bad[la]) begin
        int way = ecc.way_of(la);
        if ((way >= 0 && !row_is_clean(la, way)) || write_pending(la)) begin
          stress_gone_since.delete(la);
          continue;
        end
        if (model.memory_value(la) == stress_bad[la]) gone.push_back(la);
        else if (!stress_gone_since.exists(la)) stress_gone_since[la] = env.cycle;
        if (model.memory_value(la) != stress_bad[la] && (settled || env.cycle - stress_gone_since[la] > 4000))
          fail($sformatf("double-bit line %h left the L2 at cycle %0d, memory holds %h, %h as read expected", la,
                         stress_gone_since[la], model.memory_value(la), stress_bad[la]));
      end
      foreach (gone[i]) begin
        model.ecc_bad.delete(gone[i]);
        stress_bad.delete(gone[i]);
        stress_gone_since.delete(gone[i]);
        stress_bad_written++;
        stress_bad_logged++;
      end
    endfunction

    // An AMO writes its word a few cycles after its AmoResult, so a line
    // must stay quiet with an unchanged row for a while before its flips.
    task stress_flips();
      longint next_single = env.cycle + $urandom_range(stress.single_gap);
      longint next_double = env.cycle + $urandom_range(stress.double_gap);
      line_t candidate;
      bit [ECC_ROW_W-1:0] row_seen;
      int calm = 0;
      forever begin
        env.wait_cycles(1);
        stress_retire_bad(0);
        if (env.cycle >= next_single) begin
          line_t la = stress_private[$urandom_range(stress_private.size() - 1)];
          if (quiet(la) && flip_single(la)) next_single = env.cycle + $urandom_range(stress.single_gap);
        end
        if (stress.double_gap > 0 && env.cycle >= next_double) begin
          if (calm == 0) candidate = stress_private[$urandom_range(stress_private.size() - 1)];
          if (double_ready(candidate) && (calm == 0 || ecc.snapshot(candidate, ecc.way_of(candidate)) == row_seen)) begin
            row_seen = ecc.snapshot(candidate, ecc.way_of(candidate));
            calm++;
          end else calm = 0;
          if (calm > 64) begin
            flip_double(candidate);
            calm = 0;
            next_double = env.cycle + $urandom_range(stress.double_gap);
          end
        end
      end
    endtask

    // ROUNDS
    task stress_round(int round);
      line_t pool[$] = {stress_shared, stress_private};
      fork
        begin
          fork
            env.random_traffic(pool, stress.ops, stress.store_pct, stress.evict_pct, stress.amo_pct);
            stress_io_traffic();
            stress_flips();
            if (round == 1) env.wait_cycles(1500 + $urandom_range(1500));
            else env.wait_cycles(env.watchdog);
          join_any
          disable fork;
        end
      join
    endtask

    task stress_reset();
      $display("[%0d] reset in mid-traffic with %0d I/O reads and %0d I/O writes open, %0d double-bit lines", env.cycle,
               io.reads_open.size(), io.writes_open.size(), stress_bad.num());
      stress_bad.delete();
      stress_gone_since.delete();
      stress_bad_logged = 0;
      env.reset_block(3 + $urandom_range(4));
      env.wait_credits();
      stress_registers();
    endtask

    // Traffic stops, then the errors are switched off and the double-bit
    // lines still in the L2 are evicted through a one-way mask
    task stress_settle(string where);
      line_t left[$];
      int writes;
      do env.wait_cycles(1); while (!env.all_idle());
      env.wait_cycles(200);
      do env.wait_cycles(1); while (!env.all_idle());
      stress_retire_bad(1);
      foreach (stress_bad[la]) left.push_back(la);
      foreach (env.mems[p]) begin
        env.mems[p].fill_error_pct = 0;
        env.mems[p].write_error_pct = 0;
      end
      foreach (left[i]) begin
        if (!stress_bad.exists(left[i]) || ecc.way_of(left[i]) < 0) continue;
        env.apb.write(REG_PART_MASK_CORE + 12'(4 * 7), 32'h0);
        evict_from_l2(left[i], writes);
        env.apb.write(REG_PART_MASK_CORE + 12'(4 * 7), {16'h0, stress.core_mask});
        if (writes != 1) fail($sformatf("double-bit line %h: %0d memory writes on its eviction", left[i], writes));
      end
      stress_retire_bad(1);
      if (stress_bad.num() != 0) fail($sformatf("%0d double-bit lines still in the L2", stress_bad.num()));
      foreach (env.mems[p]) begin
        env.mems[p].fill_error_pct = 4;
        env.mems[p].write_error_pct = 4;
      end
      env.check_inclusion(where);
    endtask

    task test_stress();
      cl2_err_regs regs;
      if (!env.build.has_atomics || !env.build.has_ecc || !env.build.has_io || !env.build.has_prefetch)
        fail("the stress tests need every unit in the build");
      stress_knobs();
      bring_up();
      random_fields = 1;
      stress_registers();
      stress_pools();

      for (int round = 0; round < 3; round++) begin
        stress_round(round);
        if (round == 1) stress_reset();
        else stress_settle($sformatf("after round %0d", round + 1));
      end

      // Wind down
      random_fields = 0;
      scrub_stop();
      foreach (env.mems[p]) begin
        env.mems[p].fill_error_pct = 0;
        env.mems[p].write_error_pct = 0;
      end
      read_errors(regs);
      io.report();
      model.io_report();
      model.amo_report();
      $display("STRESS single-bit flips %0d, double-bit flips %0d, double-bit lines written to memory %0d, I/O bursts %0d",
               stress_singles, stress_doubles, stress_bad_written, stress_io_sent);
      $display("STRESS INT_STATUS %h corrected %0d uncorrectable %0d bus %0d protocol %0d", regs.status, regs.corrected,
               regs.uncorrectable, regs.bus, regs.protocol);
      if (regs.protocol != 0 || regs.status[4]) fail($sformatf("%0d protocol errors from compliant L1s", regs.protocol));
      if (stress.double_gap > 0 && stress_bad_logged == 0) fail("no double-bit line reached memory after the reset");
      if (regs.uncorrectable < stress_bad_logged)
        fail($sformatf("%0d double-bit victims written since the reset, %0d uncorrectable errors logged",
                       stress_bad_logged, regs.uncorrectable));
      if (stress_io_sent == 0 || model.stat_io_words_written == 0) fail("no I/O write checked");
      env.finish();
    endtask
