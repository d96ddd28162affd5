    // SCRUBBER AND COUNTER REGISTERS
    localparam bit [11:0] REG_SCRUB_INTERVAL = 12'h0C0;
    localparam bit [11:0] REG_SCRUB_PASSES = 12'h0C4;
    localparam int PERF_ECC_CORR = 11;
    localparam int PERF_ECC_UNCORR = 12;

    // Low half of PERF_BANK<bank>_<event>
    function bit [11:0] perf_offset(int bank, int event_index);
      return 12'h600 + 12'(128 * bank + 8 * event_index);
    endfunction

    task automatic perf_count(int bank, int event_index, output bit [31:0] value);
      env.apb.read(perf_offset(bank, event_index), value);
    endtask

    // ERR_OVERFLOW
    task automatic read_overflow(output bit [31:0] value);
      env.apb.read(12'h0A0, value);
    endtask

    task clear_overflow();
      env.apb.write(12'h0A0, 0);
    endtask

    task automatic scrub_passes(output int passes);
      bit [31:0] value;
      env.apb.read(REG_SCRUB_PASSES, value);
      passes = int'(value);
    endtask

    // Stops new offers and lets the one already offered finish
    task scrub_stop();
      env.apb.write(REG_SCRUB_INTERVAL, 0);
      env.wait_cycles(200);
      env.wait_idle();
    endtask

    function bit row_is_clean(line_t la, int way);
      for (int w = 0; w < WORDS; w++) if (ecc.stored_syndrome(la, way, w) != 0) return 0;
      return 1;
    endfunction

    // Cycles the scrubber may take for a pass of one bank, with slack for
    // the maintenance slot
    function longint pass_cycles(int interval);
      return longint'(geom.sets) * ECC_WAYS * (interval + 16) + 1000;
    endfunction

    task automatic scrub_until_passes(int target, int interval);
      int passes;
      longint start = env.cycle;
      do begin
        env.wait_cycles(50);
        scrub_passes(passes);
        if (env.cycle - start > (target / geom.banks + 1) * pass_cycles(interval))
          fail($sformatf("SCRUB_PASSES %0d, waiting for %0d", passes, target));
      end while (passes < target);
    endtask

    // Runs the scrubber until every word of the line is a codeword again
    task automatic scrub_until_clean(line_t la, int way, int interval, string what);
      longint start = env.cycle;
      env.apb.write(REG_SCRUB_INTERVAL, 32'(interval));
      do begin
        env.wait_cycles(20);
        if (env.cycle - start > 2 * pass_cycles(interval))
          fail($sformatf("%s: scrubber did not rewrite the line within two passes", what));
      end while (!row_is_clean(la, way));
      scrub_stop();
    endtask

    // AMOs to lines held E and M, then random traffic with AMOs, on the
    // full geometry. Expected answers come from the model, which executes
    // the AMOs with HAS_ATOMICS = 1 and expects UNSUPP with 0.
    task test_amo_mix();
      line_t pool[$];
      int answered = 0;
      set_latency(2, 60);
      bring_up();
      for (int i = 0; i < 8; i++) begin
        int owner = i;
        int requester = (i + 1) % CL2_NCORE;
        int reader = (i + 2) % CL2_NCORE;
        line_t la = fresh_line(i % geom.banks, i % geom.sets);
        int word = i % WORDS;
        bit size = i[1];
        int offset = word * 8 + (size ? 0 : 4 * i[2]);
        bit [3:0] op = 4'($urandom_range(8));
        word_t operand = random_operand(i);
        word_t old, new_word;
        cl2_amo_call call;
        string what = $sformatf("line %h owner %0d op %0d size %0d", la, owner, op, size);

        load(owner, la, word);
        env.wait_idle();
        if (i % 2 == 1) store(owner, la, word);
        env.wait_idle();
        old = predict(la, op, size, offset, operand, new_word);
        amo(requester, la, op, size, offset, operand, call);
        env.wait_idle();
        expect_call(call, okay_status(), what, old, 1);
        if (env.build.has_atomics && env.agents[owner].get_state(la) != MESI_I) fail({what, ": owner kept the line"});
        load(reader, la, word);
        env.wait_idle();
      end
      evict_all();

      env.make_pool(pool, 48, geom.sets < 4 ? geom.sets : 4, geom.banks);
      env.random_traffic(pool, 200, 30, 8, 15);
      env.wait_idle();
      foreach (env.agents[c]) answered += env.agents[c].amo_results;
      model.amo_report();
      if (answered < 20) fail($sformatf("only %0d AMOs answered", answered));
      if ((env.build.has_atomics ? model.stat_amo_okay : model.stat_amo_unsupp) != answered)
        fail($sformatf("%0d AMOs answered, %0d OKAY, %0d UNSUPP", answered, model.stat_amo_okay, model.stat_amo_unsupp));
      expect_no_log("after the AMOs");
      env.finish();
    endtask

    // One single-bit error per case, corrected on each read path in turn:
    // scrubber, hit, dirty and clean victim, AMO merge read, and the hit of
    // a ReadUnique that invalidates two sharers. Each case logs one
    // corrected event, counted in CNT_ECC_CORR and the bank's event counter.
    task test_ecc_paths();
      string names[6] = '{"scrubber", "hit", "dirty victim", "clean victim", "AMO", "snooped hit"};
      set_latency(4, 30);
      bring_up();
      need_ecc();

      // The scrubber cases run first, while no other line holds an error
      for (int round = 0; round < 6 * 3; round++) begin
        int path = round / 3;
        int core = round % CL2_NCORE;
        int reader = (core + 3) % CL2_NCORE;
        int other = (core + 5) % CL2_NCORE;
        int bank = round % geom.banks;
        line_t la = fresh_line(bank, (round / geom.banks) % geom.sets);
        int word = $urandom_range(WORDS - 1);
        int position = random_position(round);
        bit [7:0] syndrome = cl2_ecc_injector::syndrome_of('{position});
        bit [31:0] perf_before, perf_after, uncorrectable_events;
        int way, writes;
        string what = $sformatf("%s round %0d line %h word %0d position %0d", names[path], round, la, word, position);

        uncached_line(la, path == 2, core);
        if (path == 5) begin
          load(reader, la, word);
          env.wait_idle();
          load(other, la, word);
          env.wait_idle();
          if (env.agents[reader].get_state(la) != MESI_S || env.agents[other].get_state(la) != MESI_S)
            fail({what, ": setup did not leave two sharers"});
        end
        way = find_way(la);
        clear_errors();
        perf_count(bank, PERF_ECC_CORR, perf_before);
        ecc.flip(la, way, word, position);

        case (path)
          0: begin
            scrub_until_clean(la, way, 2 + $urandom_range(10), what);
            if (ecc.stored_data(la, way) != model.latest(la)) fail({what, ": scrubber rewrote other data"});
          end
          1: begin
            load(reader, la, word);
            env.wait_idle();
            if (last(reader, la).rsp_status != CL2_STATUS_OKAY) fail({what, ": read not OKAY"});
          end
          2, 3: begin
            evict_from_l2(la, writes);
            if (writes != (path == 2)) fail($sformatf("%s: %0d memory writes", what, writes));
          end
          4: begin
            cl2_amo_call call;
            word_t operand = random_operand(round);
            word_t old, new_word;
            int amo_word = $urandom_range(WORDS - 1);
            old = predict(la, CL2_AMO_ADD, 1, amo_word * 8, operand, new_word);
            amo(core, la, CL2_AMO_ADD, 1, amo_word * 8, operand, call);
            env.wait_idle();
            expect_call(call, okay_status(), what, old, 1);
            // The result is installed after the AmoResult has gone out
            if (env.build.has_atomics) begin
              int waited = 0;
              while (!row_is_clean(la, way) && waited++ < 200) env.wait_cycles(1);
              if (!row_is_clean(la, way)) fail({what, ": AMO left a word with old check bits"});
            end
          end
          default: begin
            store(core, la, word);
            env.wait_idle();
            if (last(core, la).rsp_opcode != CL2_RSP_DATA_UNIQUE || last(core, la).rsp_status != CL2_STATUS_OKAY)
              fail({what, ": ReadUnique not answered DataUnique OKAY"});
            if (snoops_to(la, reader, CL2_SNP_INVALIDATE) == 0) fail({what, ": sharer not snooped"});
          end
        endcase

        // Exactly one corrected event for the line
        if (path == 4 && !env.build.has_atomics) expect_no_log(what);
        else begin
          expect_log(what, LOG_ECC_CORR, la, syndrome);
          expect_counts(what, 1, 0);
          perf_count(bank, PERF_ECC_CORR, perf_after);
          perf_count(bank, PERF_ECC_UNCORR, uncorrectable_events);
          if (env.build.has_counters && perf_after != perf_before + 1)
            fail($sformatf("%s: bank %0d corrected-event counter went from %0d to %0d", what, bank, perf_before,
                           perf_after));
          if (uncorrectable_events != 0) fail($sformatf("%s: bank uncorrectable-event counter %0d", what, uncorrectable_events));
        end
        snoops.delete();
        evict_all();
      end
      env.finish();
    endtask

    // Errors on clean victims: the line is dropped without a memory write and
    // the event is logged. A double-bit line then comes back from memory.
    task test_ecc_clean_victim();
      set_latency(4, 30);
      bring_up();
      need_ecc();
      for (int round = 0; round < 12; round++) begin
        int core = round % CL2_NCORE;
        line_t la = fresh_line(round % geom.banks, (3 * round + 1) % geom.sets);
        int word = $urandom_range(WORDS - 1);
        bit double_error = (round % 3 != 2);
        int positions[$];
        int way, writes;
        bit [7:0] syndrome;
        string what;

        if (double_error) positions = '{$urandom_range(62), 0};
        else positions = '{random_position(round)};
        if (double_error) positions[1] = (round % 3 == 1) ? 64 + $urandom_range(7) : $urandom_range(63, positions[0] + 1);
        syndrome = cl2_ecc_injector::syndrome_of(positions);
        what = $sformatf("round %0d line %h word %0d positions %p", round, la, word, positions);

        uncached_line(la, 0, core);
        way = find_way(la);
        foreach (positions[i]) ecc.flip(la, way, word, positions[i]);
        clear_errors();
        evict_from_l2(la, writes);
        if (writes != 0) fail($sformatf("%s: %0d memory writes for a clean victim", what, writes));
        expect_log(what, double_error ? LOG_ECC_UNCORR : LOG_ECC_CORR, la, syndrome);
        expect_counts(what, !double_error, double_error);

        // Memory still holds the line
        load(core, la, word);
        env.wait_idle();
        if (last(core, la).rsp_status != CL2_STATUS_OKAY) fail({what, ": read after the eviction"});
        evict_all();
      end
      env.finish();
    endtask

    // The patrol scrubber at a short interval. In every bank a clean and a
    // shared line with a single-bit error are rewritten with fresh check
    // bits, a line an L1 owns is passed over, and a dirty line with a
    // double-bit error is logged at every pass and never rewritten.
    task test_ecc_scrub();
      line_t clean_lines[$], shared_lines[$], owned_lines[$], bad_lines[$];
      bit [ECC_ROW_W-1:0] bad_rows[$], owned_rows[$];
      bit [7:0] syndromes[line_t];
      int interval = 2 + $urandom_range(8);
      int passes, later, events, writes;
      bit [31:0] value;
      cl2_err_regs regs;
      bit found = 0;

      set_latency(4, 30);
      bring_up();
      need_ecc();

      // Seeded lines
      for (int b = 0; b < geom.banks; b++) begin
        line_t clean_line = fresh_line(b, 0);
        line_t shared_line = fresh_line(b, 1 % geom.sets);
        line_t owned_line = fresh_line(b, 2 % geom.sets);
        line_t bad_line = fresh_line(b, 3 % geom.sets);
        int core = b % CL2_NCORE;
        int first = $urandom_range(WORDS - 1);
        int positions[$];
        line_t seeded[3];

        uncached_line(clean_line, 0, core);
        load((core + 1) % CL2_NCORE, shared_line);
        env.wait_idle();
        load((core + 2) % CL2_NCORE, shared_line);
        load((core + 3) % CL2_NCORE, owned_line);
        uncached_line(bad_line, 1, core);
        env.wait_idle();
        if (env.agents[(core + 1) % CL2_NCORE].get_state(shared_line) != MESI_S)
          fail($sformatf("line %h not left shared", shared_line));

        seeded = '{clean_line, shared_line, owned_line};
        foreach (seeded[i]) begin
          int position = random_position(i + b);
          ecc.flip(seeded[i], find_way(seeded[i]), $urandom_range(WORDS - 1), position);
          syndromes[seeded[i]] = cl2_ecc_injector::syndrome_of('{position});
        end
        positions = '{$urandom_range(62), 0};
        positions[1] = $urandom_range(71, positions[0] + 1);
        foreach (positions[i]) ecc.flip(bad_line, find_way(bad_line), first, positions[i]);
        syndromes[bad_line] = cl2_ecc_injector::syndrome_of(positions);
        model.ecc_bad[bad_line] = 1;

        clean_lines.push_back(clean_line);
        shared_lines.push_back(shared_line);
        owned_lines.push_back(owned_line);
        bad_lines.push_back(bad_line);
        bad_rows.push_back(ecc.snapshot(bad_line, find_way(bad_line)));
        owned_rows.push_back(ecc.snapshot(owned_line, find_way(owned_line)));
      end
      clear_errors();
      clear_overflow();

      // Two passes of every bank
      env.apb.write(REG_SCRUB_INTERVAL, 32'(interval));
      env.apb.read(REG_SCRUB_INTERVAL, value);
      if (value != interval) fail($sformatf("SCRUB_INTERVAL reads %h after writing %0d", value, interval));
      scrub_until_passes(2 * geom.banks, interval);
      scrub_stop();
      scrub_passes(passes);
      env.wait_cycles(40 * interval + 400);
      scrub_passes(later);
      if (later != passes) fail($sformatf("SCRUB_PASSES went from %0d to %0d with the scrubber stopped", passes, later));

      // Array contents
      for (int b = 0; b < geom.banks; b++) begin
        for (int i = 0; i < 2; i++) begin
          line_t la = i ? shared_lines[b] : clean_lines[b];
          int way = find_way(la);
          if (!row_is_clean(la, way)) fail($sformatf("line %h: corrected word not rewritten by the scrubber", la));
          if (ecc.stored_data(la, way) != model.latest(la)) fail($sformatf("line %h: scrubber changed the data", la));
        end
        if (ecc.snapshot(bad_lines[b], find_way(bad_lines[b])) != bad_rows[b])
          fail($sformatf("line %h: uncorrectable line rewritten by the scrubber", bad_lines[b]));
        if (ecc.snapshot(owned_lines[b], find_way(owned_lines[b])) != owned_rows[b])
          fail($sformatf("line %h: line owned by an L1 was scrubbed", owned_lines[b]));
      end

      // Counters and log. The double-bit line is logged once per visit, and
      // a bank that was stopped inside a pass visited it once more.
      read_errors(regs);
      events = regs.corrected + regs.uncorrectable;
      $display("scrub interval %0d passes %0d corrected %0d uncorrectable %0d ERR_INFO %h ERR_ADDR %h", interval, passes,
               regs.corrected, regs.uncorrectable, regs.info, regs.addr);
      if (regs.corrected != 2 * geom.banks)
        fail($sformatf("CNT_ECC_CORR %0d, %0d lines corrected", regs.corrected, 2 * geom.banks));
      if (regs.uncorrectable < passes || regs.uncorrectable > passes + geom.banks)
        fail($sformatf("CNT_ECC_UNCORR %0d after %0d passes", regs.uncorrectable, passes));
      if (regs.status[4:0] != 5'b00011 || regs.bus != 0 || regs.protocol != 0)
        fail($sformatf("INT_STATUS %h bus %0d protocol %0d", regs.status, regs.bus, regs.protocol));
      foreach (syndromes[la])
        if (regs.addr == {la, 6'b0} && regs.info[15:8] == syndromes[la] && regs.info[17:16] == 2'(geom.bank_of(la)))
          found = 1;
      if (!regs.info[0] || !(regs.info[3:1] inside {LOG_ECC_CORR, LOG_ECC_UNCORR}) || !found)
        fail($sformatf("ERR_INFO %h ERR_ADDR %h is none of the seeded errors", regs.info, regs.addr));
      read_overflow(value);
      if (value != events - 1) fail($sformatf("ERR_OVERFLOW %0d with %0d events", value, events));
      if (env.build.has_counters) begin
        int corrected = 0, uncorrectable = 0;
        for (int b = 0; b < geom.banks; b++) begin
          perf_count(b, PERF_ECC_CORR, value);
          corrected += value;
          perf_count(b, PERF_ECC_UNCORR, value);
          uncorrectable += value;
        end
        if (corrected != regs.corrected || uncorrectable != regs.uncorrectable)
          fail($sformatf("bank event counters %0d corrected %0d uncorrectable, CNT_ECC_* %0d %0d", corrected,
                         uncorrectable, regs.corrected, regs.uncorrectable));
      end

      // The sharers still hold the line, so a ReadUnique snoops them
      for (int b = 0; b < geom.banks; b++) begin
        int writer = (b + 6) % CL2_NCORE;
        snoops.delete();
        store(writer, shared_lines[b]);
        env.wait_idle();
        if (snoops_to(shared_lines[b], -1, CL2_SNP_INVALIDATE) != 2)
          fail($sformatf("line %h: %0d SnpInvalidate after the scrub, the two sharers need one each", shared_lines[b],
                         snoops_to(shared_lines[b], -1, CL2_SNP_INVALIDATE)));
      end

      // Double-bit lines leave as read, then one seeded error is logged exactly
      foreach (bad_lines[b]) begin
        model.line(bad_lines[b]).latest = ecc.stored_data(bad_lines[b], find_way(bad_lines[b]));
        evict_from_l2(bad_lines[b], writes);
        if (writes != 1) fail($sformatf("line %h: %0d memory writes evicting the dirty double-bit line", bad_lines[b], writes));
        model.ecc_bad.delete(bad_lines[b]);
      end
      begin
        line_t la = fresh_line(geom.banks - 1, $urandom_range(geom.sets - 1));
        int position = random_position($urandom_range(1));
        int way;
        uncached_line(la, 1, 0);
        way = find_way(la);
        clear_errors();
        ecc.flip(la, way, $urandom_range(WORDS - 1), position);
        scrub_until_clean(la, way, interval, "last seeded line");
        expect_log("last seeded line", LOG_ECC_CORR, la, cl2_ecc_injector::syndrome_of('{position}));
        expect_counts("last seeded line", 1, 0);
        if (ecc.stored_data(la, way) != model.latest(la)) fail("last seeded line: data changed by the scrubber");
      end
      evict_all();
      env.finish();
    endtask

    // A build without ECC stores no check bits. Flipped data bits are read
    // back as stored with OKAY, and no ECC register or event counter moves.
    task test_ecc_off();
      bit [31:0] value;
      cl2_err_regs regs;
      set_latency(4, 30);
      bring_up();
      if (env.build.has_ecc) fail("the build has ECC");

      // Scrubber registers read zero and ignore writes
      env.apb.write(REG_SCRUB_INTERVAL, 32'h10);
      env.apb.read(REG_SCRUB_INTERVAL, value);
      if (value != 0) fail($sformatf("SCRUB_INTERVAL reads %h", value));
      env.apb.write(REG_SCRUB_PASSES, 32'h5);
      env.apb.read(REG_SCRUB_PASSES, value);
      if (value != 0) fail($sformatf("SCRUB_PASSES reads %h", value));
      clear_errors();

      for (int round = 0; round < 12; round++) begin
        int core = round % CL2_NCORE;
        int reader = (core + 3) % CL2_NCORE;
        line_t la = fresh_line(round % geom.banks, round % geom.sets);
        int word = $urandom_range(WORDS - 1);
        int positions[$];
        line_data_t original;
        int way, writes;
        string what;

        positions = '{$urandom_range(63)};
        if (round % 2 == 1) positions.push_back((positions[0] + 1 + $urandom_range(62)) % 64);
        what = $sformatf("round %0d line %h word %0d bits %p", round, la, word, positions);

        // The back door must hit this line's row before the flip means anything
        uncached_line(la, 1, core);
        way = find_way(la);
        original = ecc.stored_data(la, way);
        if (original != model.latest(la)) fail({what, ": array row does not hold the line"});
        foreach (positions[i]) ecc.flip(la, way, word, positions[i]);
        if (ecc.stored_data(la, way) == original) fail({what, ": flip did not reach the row"});
        model.line(la).latest = ecc.stored_data(la, way);

        load(reader, la, word);
        env.wait_idle();
        if (last(reader, la).rsp_status != CL2_STATUS_OKAY) fail({what, ": read not OKAY"});
        evict(reader, la);
        env.wait_idle();
        evict_from_l2(la, writes);
        if (writes != 1) fail($sformatf("%s: %0d memory writes for the dirty line", what, writes));
      end

      read_errors(regs);
      if (regs.status != 0 || regs.info != 0 || regs.addr != 0 || regs.corrected != 0 || regs.uncorrectable != 0 ||
          regs.bus != 0 || regs.protocol != 0)
        fail($sformatf("INT_STATUS %h ERR_INFO %h ERR_ADDR %h counters %0d %0d %0d %0d", regs.status, regs.info, regs.addr,
                       regs.corrected, regs.uncorrectable, regs.bus, regs.protocol));
      read_overflow(value);
      if (value != 0) fail($sformatf("ERR_OVERFLOW %0d", value));
      for (int b = 0; b < 4; b++) begin
        for (int event_index = PERF_ECC_CORR; event_index <= PERF_ECC_UNCORR; event_index++) begin
          env.apb.write(perf_offset(b, event_index), 32'h7);
          perf_count(b, event_index, value);
          if (value != 0) fail($sformatf("bank %0d ECC event counter %0d reads %0d", b, event_index, value));
        end
      end
      env.finish();
    endtask

    // Random traffic with single-bit errors flipped into quiet lines, AMOs in
    // the mix and, when asked for, the scrubber running. At the end every
    // line is read back on its own and logs one corrected event exactly when
    // its row still holds an error.
    task test_ecc_random_mix();
      line_t pool[$];
      line_t flipped[$];
      bit [7:0] flipped_syndrome[$];
      int ops = arg("ops", 800);
      int per_set = arg("per_set", 10);
      int amo_pct = arg("amo_pct", 10);
      int interval = arg("scrub", 0);
      int sets_used = geom.sets < 4 ? geom.sets : 4;
      int injected = 0;
      int residual = 0;
      int lines_read = 0;
      bit done = 0;
      cl2_err_regs regs;

      set_latency(2, 60);
      env.knobs.evict_permille = 4;
      env.knobs.credit_delay = 2;
      env.knobs.ack_delay = 3;
      env.knobs.snoop_delay = 2;
      env.knobs.drop_on_shared_pct = 20;
      bring_up();
      need_ecc();

      // Every line of the pool fits its set, so the L2 evicts nothing
      for (int b = 0; b < geom.banks; b++)
        for (int s = 0; s < sets_used; s++) for (int k = 0; k < per_set; k++) pool.push_back(fresh_line(b, s));
      clear_errors();
      if (interval > 0) env.apb.write(REG_SCRUB_INTERVAL, 32'(interval));

      fork
        begin
          env.random_traffic(pool, ops, 35, 8, amo_pct);
          env.wait_idle();
          if (interval > 0) scrub_stop();
          done = 1;
        end
        while (!done) begin
          line_t la = pool[$urandom_range(pool.size() - 1)];
          int way, word, position;
          env.wait_cycles(40 + $urandom_range(200));
          if (done || !quiet(la)) continue;
          way = ecc.way_of(la);
          word = $urandom_range(WORDS - 1);
          position = random_position($urandom_range(1));

          // One error per word at most, so nothing becomes uncorrectable
          if (way < 0 || ecc.stored_syndrome(la, way, word) != 0) continue;
          ecc.flip(la, way, word, position);
          flipped.push_back(la);
          flipped_syndrome.push_back(cl2_ecc_injector::syndrome_of('{position}));
          injected++;
        end
      join

      // Events under traffic are corrected ones on injected lines
      read_errors(regs);
      $display("single-bit errors injected %0d, corrected events %0d, INT_STATUS %h ERR_INFO %h", injected,
               regs.corrected, regs.status, regs.info);
      if (injected < 5) fail($sformatf("only %0d errors injected", injected));
      if (regs.uncorrectable != 0 || regs.status[1] || regs.bus != 0 || regs.protocol != 0)
        fail($sformatf("INT_STATUS %h, uncorrectable %0d, bus %0d, protocol %0d", regs.status, regs.uncorrectable,
                       regs.bus, regs.protocol));
      if (regs.corrected > 0) begin
        bit found = 0;
        foreach (flipped[i]) if ({flipped[i], 6'b0} == regs.addr && flipped_syndrome[i] == regs.info[15:8]) found = 1;
        if (!regs.info[0] || regs.info[3:1] != LOG_ECC_CORR || !found)
          fail($sformatf("ERR_INFO %h ERR_ADDR %h is no injected error", regs.info, regs.addr));
      end

      // Line by line read-back. Spontaneous evictions are stopped, because a
      // line evicted between two of its loads is read from the L2 twice.
      env.knobs.evict_permille = 0;
      foreach (env.agents[c]) foreach (env.agents[c].state[la]) evict(c, la);
      env.wait_idle();
      clear_errors();
      foreach (model.lines[la]) begin
        int way = ecc.way_of(la);
        bit bad = (way >= 0) && !row_is_clean(la, way);
        int core = lines_read % CL2_NCORE;
        int corrected;
        read_errors(regs);
        corrected = regs.corrected;
        for (int w = 0; w < WORDS; w++) load(core, la, w);
        env.wait_idle();
        evict(core, la);
        env.wait_idle();
        read_errors(regs);
        if (regs.corrected != corrected + bad || regs.uncorrectable != 0)
          fail($sformatf("read-back of line %h (way %0d, %s): corrected events %0d to %0d, uncorrectable %0d", la, way,
                         bad ? "holding an error" : "clean", corrected, regs.corrected, regs.uncorrectable));
        residual += bad;
        lines_read++;
      end
      $display("lines read back %0d, holding an error %0d", lines_read, residual);
      model.amo_report();
      if (amo_pct > 0 && env.build.has_atomics && model.stat_amo_okay == 0) fail("no AMO succeeded");
      env.finish(0);
    endtask

    // A line held M by one core whose L2 copy holds an error. A ReadShared,
    // ReadUnique or AMO of another core works on the owner's data, so it is
    // answered OKAY with that data, and the owner's data replaces the copy.
    task test_ecc_owner_data();
      string names[3] = '{"ReadShared", "ReadUnique", "AMO"};
      set_latency(4, 30);
      bring_up();
      need_ecc();
      for (int round = 0; round < 18; round++) begin
        int kind = round % 3;
        bit double_error = (round / 3) % 2 == 0;
        int owner = round % CL2_NCORE;
        int requester = (owner + 3) % CL2_NCORE;
        line_t la = fresh_line(round % geom.banks, (5 * round + 1) % geom.sets);
        int word = $urandom_range(WORDS - 1);
        int error_word = $urandom_range(WORDS - 1);
        int positions[$];
        int way, waited = 0;
        cl2_amo_call call;
        word_t operand = random_operand(round);
        word_t old, new_word;
        string what;

        positions = '{$urandom_range(63)};
        if (double_error) positions.push_back(64 + $urandom_range(7));
        what = $sformatf("%s round %0d line %h error word %0d positions %p", names[kind], round, la, error_word,
                         positions);

        store(owner, la, word);
        env.wait_idle();
        if (env.agents[owner].get_state(la) != MESI_M) fail({what, ": owner not in M"});
        way = find_way(la);
        foreach (positions[i]) ecc.flip(la, way, error_word, positions[i]);
        clear_errors();

        case (kind)
          0: load(requester, la, word);
          1: store(requester, la, word);
          default: begin
            old = predict(la, CL2_AMO_ADD, 1, word * 8, operand, new_word);
            amo(requester, la, CL2_AMO_ADD, 1, word * 8, operand, call);
          end
        endcase
        env.wait_idle();
        if (kind == 2) expect_call(call, okay_status(), what, old, 1);
        else if (last(requester, la).rsp_status != CL2_STATUS_OKAY)
          fail($sformatf("%s: status %0d", what, last(requester, la).rsp_status));
        if (env.agents[owner].get_state(la) == MESI_M) fail({what, ": owner kept the line in M"});

        // The copy in the array is the owner's line with fresh check bits
        while (!row_is_clean(la, way) && waited++ < 200) env.wait_cycles(1);
        if (ecc.way_of(la) != way || !row_is_clean(la, way)) fail({what, ": array copy not rewritten"});
        evict_all();
        if (ecc.stored_data(la, way) != model.latest(la)) fail({what, ": array copy is not the latest line"});
      end
      env.finish();
    endtask
