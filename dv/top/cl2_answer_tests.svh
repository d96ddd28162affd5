    // WAITERS ON ONE WAY
    // Requests of the given cores not yet answered in full
    function string unanswered(int cores[$]);
      string text = "";
      foreach (cores[i]) begin
        cl2_l1_agent agent = env.agents[cores[i]];
        if (agent.ops.size() > 0) text = {text, $sformatf(" core %0d %0d loads not sent,", cores[i], agent.ops.size())};
        foreach (agent.busy[la])
          if (agent.by_txn.exists(int'(agent.busy[la].req.txn)))
            text = {text, $sformatf(" core %0d %s %h sent at %0d,", cores[i],
                                    cl2_ref_model::req_name(agent.busy[la].req.opcode), la, agent.busy[la].req_cycle)};
      end
      return text;
    endfunction

    function int reads_waiting();
      int count = 0;
      foreach (env.mems[p]) count += env.mems[p].reads.size() + (env.mems[p].current != null);
      return count;
    endfunction

    // Every request of the cores answered within limit cycles
    task automatic wait_answered(int cores[$], int limit, string what);
      longint start = env.cycle;
      while (unanswered(cores) != "") begin
        env.wait_cycles(1);
        if (env.cycle - start > limit)
          fail($sformatf("%s: not answered %0d cycles after cycle %0d:%s memory reads open %0d", what, limit, start,
                         unanswered(cores), reads_waiting()));
      end
    endtask

    // One ReadShared from each core, all sent in the same cycle
    task automatic loads_together(int cores[$], line_t lines[$], string what);
      longint sent;
      env.wait_cycles(1);
      #1;
      foreach (cores[i]) load(cores[i], lines[i], $urandom_range(WORDS - 1));
      env.wait_cycles(2);
      sent = env.agents[cores[0]].busy[lines[0]].req_cycle;
      foreach (cores[i])
        if (!env.agents[cores[i]].busy.exists(lines[i]) || env.agents[cores[i]].busy[lines[i]].req_cycle != sent)
          fail($sformatf("%s: the requests did not leave in one cycle", what));
    endtask

    // Fills of held lines stay in the memory model until released
    bit held_fills[line_t];

    task hold_line_fills();
      forever begin
        env.wait_cycles(1);
        foreach (env.mems[p])
          foreach (env.mems[p].reads[i])
            if (held_fills.exists(env.mems[p].reads[i].line)) env.mems[p].reads[i].due = env.cycle + 100;
      end
    endtask

    function void release_line_fills();
      foreach (env.mems[p])
        foreach (env.mems[p].reads[i])
          if (held_fills.exists(env.mems[p].reads[i].line)) env.mems[p].reads[i].due = env.cycle;
      held_fills.delete();
    endfunction

    // Every core may allocate way 15 only. Seven cores miss on seven lines
    // of one set in one cycle, and each miss must take the way in turn.
    task test_way15_waiters();
      int rounds = arg("rounds", 20);
      int limit = arg("limit", 6000);
      int way = arg("way", 15);
      set_latency(4, 40);
      bring_up();
      env.write_masks(16'(1 << way));
      for (int round = 0; round < rounds; round++) begin
        int bank = round % geom.banks;
        int set = $urandom_range(geom.sets - 1);
        int cores[$];
        line_t lines[$];
        string what = $sformatf("round %0d bank %0d set %0d", round, bank, set);
        for (int k = 0; k < 7; k++) begin
          cores.push_back((round + k) % CL2_NCORE);
          lines.push_back(fresh_line(bank, set));
        end
        env.wait_idle();
        env.wait_credits();
        loads_together(cores, lines, what);
        wait_answered(cores, limit, what);
        foreach (cores[i])
          if (last(cores[i], lines[i]).rsp_status != CL2_STATUS_OKAY)
            fail($sformatf("%s: core %0d ReadShared %h answered with status %0d", what, cores[i], lines[i],
                           last(cores[i], lines[i]).rsp_status));
        $display("[%0d] WAY15 %s: seven misses answered", env.cycle, what);
      end
      env.wait_idle();
      env.write_masks(16'h0000);
      env.finish();
    endtask

    // Cores 0 to 4 may allocate every way but way 15 and pin them with 15
    // misses whose fills are held. Cores 5 to 7 may allocate any way, so way
    // 15 is the only one free for their nine misses of the set, which must
    // take it in turn before the held fills return.
    task test_way15_pinned();
      int rounds = arg("rounds", 12);
      int limit = arg("limit", 6000);
      int way = arg("way", 15);
      int waiting[$] = '{5, 6, 7};
      set_latency(4, 40);
      bring_up();
      fork
        hold_line_fills();
      join_none
      for (int c = 0; c < CL2_NCORE; c++)
        env.apb.write(REG_PART_MASK_CORE + 12'(4 * c), c < 5 ? 32'(16'hFFFF & ~(16'h1 << way)) : 32'hFFFF);
      for (int round = 0; round < rounds; round++) begin
        int bank = round % geom.banks;
        int set = (round / geom.banks) % geom.sets;
        int pinning[$];
        line_t pins[$];
        longint start;
        string what = $sformatf("round %0d bank %0d set %0d, every way but %0d pinned by held fills", round, bank,
                                set, way);

        // Every other way pinned
        for (int c = 0; c < 5; c++)
          for (int k = 0; k < 3; k++) begin
            line_t la = fresh_line(bank, set);
            held_fills[la] = 1;
            pins.push_back(la);
            pinning.push_back(c);
            load(c, la, $urandom_range(WORDS - 1));
          end
        start = env.cycle;
        foreach (pins[i])
          while (!ar_count.exists(pins[i])) begin
            env.wait_cycles(1);
            if (env.cycle - start > limit) fail($sformatf("%s: no fill read of the pinning miss %h", what, pins[i]));
          end

        // Nine misses for the free way
        env.wait_cycles(1);
        #1;
        for (int k = 0; k < 9; k++) load(waiting[k % 3], fresh_line(bank, set), $urandom_range(WORDS - 1));
        wait_answered(waiting, limit, what);
        foreach (pins[i])
          if (!env.agents[pinning[i]].busy.exists(pins[i]) ||
              env.agents[pinning[i]].busy[pins[i]].first_beat_cycle >= 0)
            fail($sformatf("%s: pinning miss %h answered while its fill was held", what, pins[i]));
        $display("[%0d] WAY15 %s: nine misses answered", env.cycle, what);

        release_line_fills();
        env.wait_idle();
        evict_all();
      end
      env.write_masks(16'h0000);
      env.finish();
    endtask

    // S ANSWER TO A SNPINVALIDATE
    // The snooped core answers S, or SData from M, and the L2 must take it
    // for the I answer: the core leaves the directory at that answer and is
    // not snooped again for the same request. In the fourth kind of round
    // hits of two other cores on the bank and a random snoop delay move the
    // SData answer against the data port.
    task test_snoop_s_to_invalidate();
      int rounds = arg("rounds", 24);
      int first_kind = arg("kind", 0);
      int kinds = arg("kinds", 4);
      bit legal = arg("legal", 0);  // compliant I answers instead
      set_latency(4, 30);
      env.knobs.drop_on_shared_pct = 0;
      bring_up();
      for (int round = 0; round < rounds; round++) begin
        int kind = (first_kind + round % kinds) % 4;
        int bank = round % geom.banks;
        line_t la = fresh_line(bank, $urandom_range(geom.sets - 1));
        int owner = 1 + round % 3;
        int other = 1 + (round + 1) % 3;
        int requester = 4 + round % 4;
        int busy_cores[2] = '{0, 4 + (round + 1) % 4};
        line_t busy_lines[2][2];
        cl2_l1_request entry;
        string what;

        // Lines of the bank in the L2 only, for the hits
        if (kind == 3) begin
          foreach (busy_lines[c, k]) begin
            busy_lines[c][k] = fresh_line(bank, $urandom_range(geom.sets - 1));
            load(busy_cores[c], busy_lines[c][k]);
          end
          env.wait_idle();
          evict_all();
          env.knobs.snoop_delay = $urandom_range(6);
        end

        // o and x sharers, or o owner of a dirty copy
        if (kind >= 2) store(owner, la, $urandom_range(WORDS - 1));
        else begin
          load(owner, la);
          env.wait_idle();
          load(other, la);
        end
        env.wait_idle();
        snoops.delete();
        if (legal) env.agents[owner].choose_answer(la, kind >= 2 ? CL2_SRSP_INV_DATA : CL2_SRSP_INV);
        else env.agents[owner].choose_answer(la, kind >= 2 ? CL2_SRSP_SHARED_DATA : CL2_SRSP_SHARED);

        // ReadUnique from r, or CleanUnique from the sharer x
        if (kind == 1) begin
          what = $sformatf("round %0d line %h: core %0d CleanUnique, core %0d answers SnpRespS", round, la, other,
                           owner);
          store(other, la, $urandom_range(WORDS - 1));
        end else begin
          what = $sformatf("round %0d line %h: core %0d ReadUnique, core %0d answers %s", round, la, requester,
                           owner, kind >= 2 ? "SnpRespSData from M" : "SnpRespS");
          store(requester, la, $urandom_range(WORDS - 1));
        end
        if (kind == 3) begin
          int gap = $urandom_range(30);
          what = $sformatf("%s with hits %0d cycles later and snoop delay %0d", what, gap, env.knobs.snoop_delay);
          env.wait_cycles(gap);
          foreach (busy_lines[c, k]) load(busy_cores[c], busy_lines[c][k]);
        end
        env.wait_idle();
        env.knobs.snoop_delay = 0;

        if (snoops_to(la, owner) != 1)
          fail($sformatf("%s: %0d snoops to core %0d, one expected", what, snoops_to(la, owner), owner));
        if (kind == 0 && snoops_to(la, other) != 1)
          fail($sformatf("%s: %0d snoops to core %0d, one expected", what, snoops_to(la, other), other));
        entry = last(kind == 1 ? other : requester, la);
        if (entry.rsp_opcode != (kind == 1 ? CL2_RSP_UPGRADE_ACK : CL2_RSP_DATA_UNIQUE) ||
            entry.rsp_status != CL2_STATUS_OKAY)
          fail($sformatf("%s: answered %s status %0d", what, cl2_ref_model::rsp_name(entry.rsp_opcode),
                         entry.rsp_status));
        if (env.agents[owner].chosen_answers.exists(la)) fail($sformatf("%s: the chosen answer was never sent", what));

        // The next reader snoops only the new owner
        snoops.delete();
        load(owner, la);
        env.wait_idle();
        if (snoops_to(la) != 1 || snoops_to(la, kind == 1 ? other : requester) != 1)
          fail($sformatf("%s: core %0d ReadShared afterwards sent %0d snoops", what, owner, snoops_to(la)));
        evict_all();
      end
      env.check_inclusion("after the rounds");
      env.finish();
    endtask

    // I ANSWER TO A SNPSHARED
    // Core o owns the line and answers the SnpShared of a ReadShared with an
    // I answer. The ReadShared must still get DataShared, and its core must
    // be a sharer that a later reader does not snoop.
    task test_snoop_shared_resp_i();
      int rounds = arg("rounds", 12);
      int first_kind = arg("kind", 0);
      int kinds = arg("kinds", 3);
      bit legal = arg("legal", 0);  // S answers instead
      string names[3] = '{"E, SnpRespI", "E, SnpRespIData", "M, SnpRespIData"};
      set_latency(4, 30);
      env.knobs.drop_on_shared_pct = 0;
      bring_up();
      for (int round = 0; round < rounds; round++) begin
        int kind = (first_kind + round % kinds) % 3;
        line_t la = fresh_line(round % geom.banks, $urandom_range(geom.sets - 1));
        int owner = round % 4;
        int reader = 4 + round % 2;
        int later = 6 + round % 2;
        cl2_l1_request entry;
        string what = $sformatf("round %0d line %h: core %0d owner in %s, core %0d ReadShared", round, la, owner,
                                names[kind], reader);

        // Owner in E by ReadUnique, or in M
        if (kind == 2) store(owner, la, $urandom_range(WORDS - 1));
        else env.agents[owner].send_request(l1_op(OP_LOAD, la, $urandom_range(WORDS - 1)), CL2_REQ_READ_UNIQUE);
        env.wait_idle();
        if (env.agents[owner].get_state(la) != (kind == 2 ? MESI_M : MESI_E))
          fail($sformatf("%s: owner holds %s", what, env.agents[owner].get_state(la).name()));
        snoops.delete();
        if (legal) env.agents[owner].choose_answer(la, kind == 0 ? CL2_SRSP_SHARED : CL2_SRSP_SHARED_DATA);
        else env.agents[owner].choose_answer(la, kind == 0 ? CL2_SRSP_INV : CL2_SRSP_INV_DATA);

        load(reader, la, $urandom_range(WORDS - 1));
        env.wait_idle();
        if (snoops_to(la) != 1 || snoops_to(la, owner, CL2_SNP_SHARED) != 1)
          fail($sformatf("%s: %0d snoops, one SnpShared to the owner expected", what, snoops_to(la)));
        entry = last(reader, la);
        if (entry.rsp_opcode != CL2_RSP_DATA_SHARED || entry.rsp_status != CL2_STATUS_OKAY)
          fail($sformatf("%s: answered %s status %0d at cycle %0d, DataShared expected", what,
                         cl2_ref_model::rsp_name(entry.rsp_opcode), entry.rsp_status, entry.first_beat_cycle));
        if (env.agents[reader].get_state(la) != MESI_S)
          fail($sformatf("%s: reader holds %s", what, env.agents[reader].get_state(la).name()));

        // A sharer is not snooped by the next reader
        snoops.delete();
        load(later, la, $urandom_range(WORDS - 1));
        env.wait_idle();
        entry = last(later, la);
        if (snoops_to(la) != 0) fail($sformatf("%s: core %0d ReadShared afterwards sent %0d snoops", what, later,
                                               snoops_to(la)));
        if (entry.rsp_opcode != CL2_RSP_DATA_SHARED)
          fail($sformatf("%s: core %0d ReadShared afterwards answered %s", what, later,
                         cl2_ref_model::rsp_name(entry.rsp_opcode)));
        evict_all();
      end
      env.check_inclusion("after the rounds");
      env.finish();
    endtask

    // PREFETCH COVER AFTER A LOWER DISTANCE
    task automatic invalidate_line(line_t la, string what);
      bit [1:0] status;
      mnt_command(MNT_CLEAN_INV_ADDR, la);
      mnt_wait(status, what);
      if (status != CL2_STATUS_OKAY) fail($sformatf("%s: invalidate of %h ended with %0d", what, la, status));
    endtask

    // A stream trained with distance 8 leaves a cover of 8. With distance 1
    // the next miss is inside the cover and requests nothing, and from then
    // on each miss requests the line after it. A prefetched line is
    // invalidated before its demand, so the demand misses and trains.
    task test_pf_cover_lowered();
      int core = arg("core", 2);
      int first_distance = arg("first_distance", 8);
      longint page = 64'h58_0000 + longint'($urandom_range(4095));
      bit [11:0] ctrl = REG_PF_CTRL + 12'(4 * core);
      bit present[line_t];  // prefetched and still in the L2
      int mark;
      if (!env.build.has_prefetch) fail("the build has no prefetcher");
      set_latency(20, 20);
      env.knobs.drop_on_shared_pct = 0;
      bring_up();

      env.apb.write(ctrl, pf_ctrl(1, 1, first_distance));
      mark = pf_lines.size();
      train(core, page, '{4, 5, 6});
      expect_prefetches(mark, '{page_line(page, 6 + first_distance)},
                        $sformatf("distance %0d degree 1, misses at 4, 5 and 6", first_distance));
      present[page_line(page, 6 + first_distance)] = 1;

      env.apb.write(ctrl, pf_ctrl(1, 1, 1));
      for (int offset = 7; offset <= 13; offset++) begin
        string what = $sformatf("distance 1 after %0d, miss at %0d of page %h", first_distance, offset, page);
        line_t la = page_line(page, offset);
        line_t next = page_line(page, offset + 1);
        line_t expected[$];
        if (present.exists(la)) begin
          invalidate_line(la, what);
          present.delete(la);
        end
        // Step 1 lies inside the cover left by the first window
        if (!(offset == 7 && first_distance > 1) && !present.exists(next)) expected.push_back(next);
        mark = pf_lines.size();
        train(core, page, '{offset});
        expect_prefetches(mark, expected, what);
        foreach (expected[i]) present[expected[i]] = 1;
      end
      env.apb.write(ctrl, pf_ctrl(0, 1, 1));
      $display("PF_COVER %0d prefetch fills", pf_lines.size());
      env.finish();
    endtask
