    // VICTIM RAM ERROR ON A MISS THAT TAKES THE ENTRY
    // A dirty line is evicted while memory holds back AW and W, so its
    // victim entry stays open with the data. One or two bits of a word are
    // flipped in every victim RAM copy of the line, and another core then
    // misses on it. A miss that takes the entry's data must install the
    // word as read (corrected for one bit), be answered OKAY and log the
    // error with the line's address and syndrome. The memory write reads
    // the copy again and logs it once more.
    task test_spec_victim_take();
      int rounds = arg("rounds", 8);
      int taken = 0;
      set_latency(4, 30);
      bring_up();
      need_ecc();
      if (victim_ram == null) fail("no back door to the victim RAMs");
      for (int round = 0; round < rounds; round++) begin
        int bank = round % geom.banks;
        int port = geom.port_of(geom.line_of(bank, 0, 0));
        int core = round % CL2_NCORE;
        int reader = (core + 2) % CL2_NCORE;
        bit single = round % 2;
        line_t target = fresh_line(bank, (round + 1) % geom.sets);
        line_t fillers[3];
        int word = $urandom_range(WORDS - 1);
        int positions[$];
        int rows[$];
        longint fills_before, start;
        bit took;
        bit [ECC_ROW_W-1:0] flipped;
        line_data_t expected;
        bit [7:0] syndrome;
        string what;

        // One data bit, or two data bits, a data and a check bit
        if (single) positions.push_back($urandom_range(63));
        else if (round % 4 == 0) begin
          positions.push_back($urandom_range(62));
          positions.push_back($urandom_range(63, positions[0] + 1));
        end else begin
          positions.push_back($urandom_range(63));
          positions.push_back(64 + $urandom_range(7));
        end
        syndrome = cl2_ecc_injector::syndrome_of(positions);
        what = $sformatf("round %0d line %h bank %0d word %0d positions %p", round, target, bank, word, positions);

        // Dirty lines in the L2 that no L1 holds
        foreach (fillers[i]) begin
          fillers[i] = fresh_line(bank, (round + 2 + i) % geom.sets);
          uncached_line(fillers[i], 1, (core + 1 + i) % CL2_NCORE);
        end
        uncached_line(target, 1, core);
        clear_errors();

        // Evictions with AW and W held
        env.mems[port].aw_ready_pct = 0;
        env.mems[port].w_ready_pct = 0;
        foreach (fillers[i]) push_out(fillers[i], (core + 4 + i) % CL2_NCORE);
        push_out(target, (core + 7) % CL2_NCORE);
        victim_rows_of(target, rows);
        if (rows.size() == 0) begin
          env.mems[port].aw_ready_pct = 100;
          env.mems[port].w_ready_pct = 100;
          fail({what, ": no victim entry holds the line"});
        end

        // Flip the word in every copy
        foreach (rows[i])
          foreach (positions[j])
            victim_ram.flip(bank, rows[i] / 8, rows[i] % 8, cl2_ecc_injector::bit_index(word, positions[j]));
        flipped = victim_ram.row(bank, rows[0] / 8, rows[0] % 8);
        expected = single ? model.latest(target) : flipped[CL2_LINE_W-1:0];
        model.line(target).latest = expected;

        // The miss, answered while memory still holds its writes back
        fills_before = fills();
        start = env.cycle;
        load(reader, target, word);
        while (!env.agents[reader].idle() && env.cycle - start < 400) env.wait_cycles(1);
        took = env.agents[reader].idle() && fills() == fills_before;
        env.mems[port].aw_ready_pct = 100;
        env.mems[port].w_ready_pct = 100;
        env.wait_idle();
        $display("[%0d] SPEC_VICTIM_TAKE %s: %s, %0d copies flipped", env.cycle, what,
                 took ? "the miss took the entry" : "the miss waited for memory", rows.size());

        // OKAY with the data as read and the event logged. When the entry
        // handed its data over, its memory write may or may not read the
        // copy again.
        if (last(reader, target).rsp_status != CL2_STATUS_OKAY)
          fail($sformatf("%s: miss answered with status %0d", what, last(reader, target).rsp_status));
        expect_log(what, single ? LOG_ECC_CORR : LOG_ECC_UNCORR, target, syndrome);
        if (took) begin
          cl2_err_regs regs;
          read_errors(regs);
          if ((single ? regs.uncorrectable : regs.corrected) != 0 || !((single ? regs.corrected : regs.uncorrectable) inside {1, 2}))
            fail($sformatf("%s: counters corrected %0d uncorrectable %0d after a take", what, regs.corrected,
                           regs.uncorrectable));
          taken++;
        end else begin
          if (model.memory[target] != expected) fail({what, ": memory does not hold the line as read"});
          expect_counts(what, single ? 1 : 0, single ? 0 : 1);
        end
        evict_all();
      end
      $display("SPEC_VICTIM_TAKE %0d of %0d misses took the victim entry's data", taken, rounds);
      if (taken == 0) fail("no miss took a victim entry's data");
      env.finish();
    endtask

    // LOADED HIT WITH THE SCRUBBER OR THE PREFETCHER
    // The loaded-hit stream of eight cores on bank 0 with the scrubber
    // offering an operation every few cycles, or with every core's
    // prefetcher trained by misses to the other banks. The 96-cycle budget
    // counts the maintenance slots and no prefetch, so every hit must stay
    // within it.
    task test_spec_loaded_hit_scrub();
      line_t pool[$];
      int interval = arg("scrub", 4);
      longint ramp = arg("ramp", 400);
      longint window = arg("window", 4000);
      longint t0, t1;
      int passes_before, passes;
      stream_setup(pool);
      need_ecc();
      env.apb.write(REG_SCRUB_INTERVAL, 32'(interval));
      t0 = env.cycle + ramp;
      t1 = t0 + window;
      fork
        streams.hit_stream(pool, ramp + window + 200, 1);
        begin
          env.wait_cycles(int'(t0 - env.cycle));
          scrub_passes(passes_before);
          env.wait_cycles(int'(t1 - env.cycle));
          scrub_passes(passes);
        end
      join
      scrub_stop();
      $display("SPEC_LOADED_HIT_SCRUB interval %0d, %0d scrub passes in the window", interval, passes - passes_before);
      if (passes == passes_before) fail("no scrub pass finished in the window");
      check_hits("spec_loaded_hit_scrub", t0, t1);
      env.finish();
    endtask

    task automatic prefetch_trainer(int core, longint stop, int gap, ref int trained);
      longint page = 64'h40000 + core * 64'h100;
      int offset = 0;
      while (env.cycle < stop) begin
        line_t la = page_line(page, offset);
        offset++;
        if (offset == 64) begin
          page += 64'h800;
          offset = 0;
        end
        if (geom.bank_of(la) == 0) continue;
        load(core, la, 0);
        evict(core, la);
        trained++;
        env.wait_cycles(gap);

        // The stream counts the core's completions, so the miss leaves them
        for (int i = env.agents[core].done.size() - 1; i >= 0; i--)
          if (env.agents[core].done[i].req.line == la) begin
            env.agents[core].done.delete(i);
            break;
          end
      end
    endtask

    // Bank 0 takes a prefetch only in a request slot that no core can use,
    // so under this load it may take none. The other banks must take some,
    // or the prefetchers were never trained.
    task test_spec_loaded_hit_prefetch();
      line_t pool[$];
      longint ramp = arg("ramp", 400);
      longint window = arg("window", 4000);
      int gap = arg("train_gap", 100);
      longint t0, t1;
      int trained = 0;
      int trainers_done = 0;
      bit [31:0] issued_before[4], issued[4];
      int elsewhere = 0;
      stream_setup(pool);
      if (!env.build.has_prefetch) fail("the build has no prefetcher");
      foreach (env.agents[c]) env.apb.write(REG_PF_CTRL + 12'(4 * c), pf_ctrl(1, 4, 1));
      t0 = env.cycle + ramp;
      t1 = t0 + window;
      fork
        streams.hit_stream(pool, ramp + window + 200, 1);
        for (int c = 0; c < CL2_NCORE; c++) begin
          automatic int core = c;
          fork
            begin
              prefetch_trainer(core, t1 + 200, gap, trained);
              trainers_done++;
            end
          join_none
        end
        begin
          env.wait_cycles(int'(t0 - env.cycle));
          for (int b = 0; b < geom.banks; b++) perf_count(b, PEV_PF_ISSUED, issued_before[b]);
          env.wait_cycles(int'(t1 - env.cycle));
          for (int b = 0; b < geom.banks; b++) perf_count(b, PEV_PF_ISSUED, issued[b]);
        end
      join
      while (trainers_done < CL2_NCORE) env.wait_cycles(1);
      env.wait_idle();
      foreach (env.agents[c]) env.apb.write(REG_PF_CTRL + 12'(4 * c), pf_ctrl(0, 1, 1));
      for (int b = 1; b < geom.banks; b++) elsewhere += int'(issued[b] - issued_before[b]);
      $display("SPEC_LOADED_HIT_PREFETCH %0d training misses, prefetches taken in the window: %0d by bank 0, %0d by the others",
               trained, issued[0] - issued_before[0], elsewhere);
      if (elsewhere == 0) fail("no bank took a prefetch in the window");
      check_hits("spec_loaded_hit_prefetch", t0, t1);
      env.finish();
    endtask

    // LOADED HIT WITH SHARED LINES BEING WRITTEN
    // The loaded-hit stream, with one core at a time storing to a stream
    // line and writing it back, so that reads of that line snoop the
    // writer. The budget assumes hits that need no snoop, so only those are
    // held to 96 cycles. The snooped ones are printed.
    task automatic share_writer(line_t pool[$], longint stop, int gap, ref int stores);
      while (env.cycle < stop) begin
        line_t la = pool[$urandom_range(pool.size() - 1)];
        int core = $urandom_range(CL2_NCORE - 1);
        cl2_l1_agent agent = env.agents[core];
        if (!agent.busy.exists(la) && !agent.releasing.exists(la)) begin
          store(core, la, $urandom_range(WORDS - 1));
          evict(core, la);
          stores++;
        end
        env.wait_cycles(gap);
      end
    endtask

    task test_spec_loaded_hit_shared();
      line_t pool[$];
      longint ramp = arg("ramp", 400);
      longint window = arg("window", 4000);
      int gap = arg("store_gap", 20);
      longint t0, t1;
      int stores = 0;
      cl2_l1_request grants[$];
      int grant_core[$];
      int worst_plain = 0, worst_snooped = 0, plain = 0, snooped = 0, misses = 0;
      int worst_index = -1;
      stream_setup(pool);
      t0 = env.cycle + ramp;
      t1 = t0 + window;
      fork
        streams.hit_stream(pool, ramp + window + 200, 1);
        share_writer(pool, t1 + 200, gap, stores);
      join
      env.wait_idle();

      streams.stream_grants(t0, t1, grants, grant_core);
      foreach (grants[i]) begin
        int latency = int'(grants[i].first_beat_cycle - grants[i].req_cycle);
        line_t la = grants[i].req.line;
        if (filled_between(la, grants[i].req_cycle, grants[i].first_beat_cycle)) misses++;
        else if (streams.snooped_between(la, grants[i].req_cycle, grants[i].first_beat_cycle)) begin
          snooped++;
          if (latency > worst_snooped) worst_snooped = latency;
        end else begin
          plain++;
          if (latency > worst_plain) begin
            worst_plain = latency;
            worst_index = i;
          end
        end
      end
      $display("SPEC_LOADED_HIT_SHARED %0d stores, %0d hits without a snoop, %0d with one, %0d misses", stores, plain,
               snooped, misses);
      $display("TARGET spec_loaded_hit_shared max=%0d (limit 96) snooped max=%0d", worst_plain, worst_snooped);
      if (snooped == 0) fail("no hit met a snoop of its line");
      if (plain == 0) fail("no hit without a snoop in the window");
      if (worst_plain > 96)
        fail($sformatf("loaded hit took %0d cycles: core %0d %h REQ at %0d", worst_plain, grant_core[worst_index],
                       grants[worst_index].req.line, grants[worst_index].req_cycle));
      env.finish();
    endtask

    // MAINTENANCE RACING A MISS OF ITS LINE
    // A by-address clean or clean and invalidate is written while a core's
    // load or store of the same line misses, at offsets that put the
    // command before the REQ, during the fill and after the install. Every
    // fourth round an I/O full-line write to the line joins the race. The
    // operation must end OKAY with memory as of B holding the line's data
    // at the command or later data, and the miss must complete OKAY.
    task test_spec_mnt_miss_race();
      int rounds = arg("rounds", 64);
      int spread = arg("spread", 60);
      int by_offset[int];
      set_latency(20, 40);
      env.knobs.drop_on_shared_pct = 0;
      io_setup();
      bring_up();
      env.apb.write(REG_INT_ENABLE, INT_MNT_DONE);
      end_watch = 1;
      for (int round = 0; round < rounds; round++) begin
        bit [2:0] op = round % 2 ? MNT_CLEAN_INV_ADDR : MNT_CLEAN_ADDR;
        bit writes_line = (round / 2) % 2;
        bit with_io = round % 4 == 3;
        int bank = round % geom.banks;
        line_t la = fresh_line(bank, (round / geom.banks) % geom.sets);
        int core = round % CL2_NCORE;
        int delay = $urandom_range(spread);
        bit [1:0] status;
        cl2_io_xfer write;
        string what = $sformatf("round %0d, %s of %h with a %s %0d cycles after the command%s", round, mnt_name(op), la,
                                writes_line ? "store" : "load", delay, with_io ? " and an I/O write" : "");

        if (round % 8 >= 4) uncached_line(la, 1, (core + 3) % CL2_NCORE);
        if (op == MNT_CLEAN_ADDR) model.clean_begin(la);
        fork
          mnt_checked(op, la, 0, status, what);
          begin
            env.wait_cycles(delay);
            if (writes_line) store(core, la, $urandom_range(WORDS - 1));
            else load(core, la, $urandom_range(WORDS - 1));
            if (with_io) begin
              write = full_line_write(la, 6'(40 + round % 8));
              io.push(write);
            end
          end
        join
        env.wait_idle();
        if (op == MNT_CLEAN_ADDR) model.clean_end(la);
        by_offset[delay / 10]++;

        if (status != CL2_STATUS_OKAY) fail($sformatf("%s: OP_STATUS %0d", what, status));
        if (last(core, la).rsp_status != CL2_STATUS_OKAY) fail({what, ": the miss was not answered OKAY"});
        if (with_io && write.resp[0] != AXI_OKAY) fail($sformatf("%s: I/O write answered %0d", what, write.resp[0]));
        evict_all();
      end
      end_watch = 0;
      end_report("operations racing a miss of their line");
      $display("SPEC_MNT_MISS_RACE rounds by tens of cycles of delay %p", by_offset);
      if (end_lines_taken + end_lines_later < rounds / 2) fail("too few lines checked against memory at the ends");
      io.report();
      env.finish();
    endtask

    // RESET WITH EVERY UNIT BUSY
    // Random core and I/O traffic against a slow memory that holds back
    // every B, with a flush or an operation running, then a reset. After
    // release the registers read their reset values, INIT_DONE comes by
    // R + SETS + 3, and the traffic that follows must match the model,
    // which keeps only what memory acknowledged with W.
    task test_spec_reset_busy();
      line_t pool[$];
      int rounds = arg("rounds", 4);
      set_latency(60, 120);
      env.knobs.evict_permille = 4;
      io_setup();
      streams = new(env);
      bring_up();
      env.make_pool(pool, arg("pool", 96), geom.sets, geom.banks);
      for (int round = 0; round < rounds; round++) begin
        longint release_cycle;
        bit [31:0] value;
        foreach (env.mems[p]) env.memory_at_b.b_delay[p] = 150;
        // The APB writes finish before the traffic is cut
        fork
          begin
            fork
              env.random_traffic(pool, 100000);
              forever begin
                bit write = $urandom_range(1);
                io.push(io_gen.make(write, pool[$urandom_range(pool.size() - 1)], 6'($urandom_range(3) + (write ? 32 : 0))));
                env.wait_cycles($urandom_range(30));
              end
            join_none
            env.wait_cycles(200 + $urandom_range(200));
            if (round % 2 == 0) env.apb.write(REG_FLUSH_CTRL, 32'h1);
            else mnt_command(MNT_CLEAN_INV_ADDR, pool[$urandom_range(pool.size() - 1)]);
            env.wait_cycles(20 + $urandom_range(200));
            disable fork;
          end
        join

        // Busy at the reset
        env.apb.read(REG_MNT_STATUS, value);
        $display("[%0d] SPEC_RESET_BUSY round %0d: reset with MNT_STATUS %h, %0d and %0d reads open", env.cycle, round,
                 value, env.mems[0].reads.size(), env.mems[1].reads.size());
        env.reset_block(2 + round);
        release_cycle = env.cycle;
        foreach (env.mems[p]) env.memory_at_b.b_delay[p] = 0;
        streams.poll_init(release_cycle);
        env.apb.read(REG_MNT_STATUS, value);
        if (value != 0) fail($sformatf("round %0d: MNT_STATUS %h after init, 0 expected", round, value));
        env.apb.read(REG_FLUSH_PROGRESS, value);
        if (value != 0) fail($sformatf("round %0d: FLUSH_PROGRESS %0d after reset", round, value));
        env.apb.read(REG_INT_STATUS, value);
        if (value != 0) fail($sformatf("round %0d: INT_STATUS %h after reset", round, value));
        env.apb.write(REG_INT_ENABLE, 32'h1F);
        env.wait_credits();
        env.random_traffic(pool, 200);
        env.wait_idle();
      end
      env.finish();
    endtask

    // RELEASE FROM A CORE THAT HOLDS NOTHING
    // A core sends an Evict or a WriteBack with random data for a line the
    // directory does not give it: absent from the L2, clean or dirty with no
    // L1 copy, shared by others, or held E or M by another core. It must
    // get WbAck OKAY, one protocol error must be logged with the line's
    // address, and the line must keep its data and holders.
    task test_spec_stray_release();
      set_latency(4, 30);
      bring_up();
      for (int round = 0; round < arg("rounds", 24); round++) begin
        int bank = round % geom.banks;
        int kind = round % 6;
        bit writeback = (round / 6) % 2 ? kind % 2 == 0 : kind % 2 == 1;
        int core = round % CL2_NCORE;
        int other = (core + 1) % CL2_NCORE;
        int third = (core + 2) % CL2_NCORE;
        line_t la = fresh_line(bank, (round / geom.banks) % geom.sets);
        cl2_l1_agent agent = env.agents[core];
        cl2_srsp_message message = new();
        cl2_err_regs regs;
        string state_name;
        string what;

        case (kind)
          0: state_name = "absent";
          1: begin
            uncached_line(la, 0, other);
            state_name = "clean in the L2 only";
          end
          2: begin
            uncached_line(la, 1, other);
            state_name = "dirty in the L2 only";
          end
          3: begin
            load(other, la);
            load(third, la);
            state_name = "shared by two other cores";
          end
          4: begin
            load(other, la);
            state_name = "exclusive in another core";
          end
          default: begin
            store(other, la, $urandom_range(WORDS - 1));
            state_name = "modified in another core";
          end
        endcase
        env.wait_idle();
        clear_errors();
        what = $sformatf("round %0d core %0d %s of %h, %s", round, core, writeback ? "WriteBack" : "Evict", la, state_name);

        // The stray message
        message.line = la;
        message.txn = 6'(agent.free_rel_txn.pop_front());
        message.opcode = writeback ? CL2_SRSP_WRITEBACK : CL2_SRSP_EVICT;
        for (int w = 0; w < WORDS; w++) message.data[64*w+:64] = {$urandom(), $urandom()};
        model.stray_release(core, la, message.txn);
        agent.releasing[la] = 1;
        agent.srsp_queue.push_back(message);
        env.wait_idle();

        // One protocol error, logged with the line
        read_errors(regs);
        if (regs.protocol != 1 || regs.corrected != 0 || regs.uncorrectable != 0 || regs.bus != 0)
          fail($sformatf("%s: counters corrected %0d uncorrectable %0d bus %0d protocol %0d, one protocol error expected",
                         what, regs.corrected, regs.uncorrectable, regs.bus, regs.protocol));
        if (regs.status[4:0] != 5'h10) fail($sformatf("%s: INT_STATUS %h, protocol bit alone expected", what, regs.status));
        if (!regs.info[0] || regs.info[3:1] != 3'd5 || regs.info[15:8] != 0 || regs.info[17:16] != 2'(bank))
          fail($sformatf("%s: ERR_INFO %h, a protocol error of bank %0d expected", what, regs.info, bank));
        if (regs.addr != {la, 6'b0}) fail($sformatf("%s: ERR_ADDR %h, expected %h", what, regs.addr, {la, 6'b0}));

        // Data and holders as before
        load(core, la, $urandom_range(WORDS - 1));
        env.wait_idle();
        if (last(core, la).rsp_status != CL2_STATUS_OKAY) fail({what, ": later read not answered OKAY"});
        env.check_inclusion(what);
        clear_errors();
        evict_all();
      end
      env.finish();
    endtask
