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
        if (!single) model.ecc_bad[target] = 1;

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

        // A corrected word is answered OKAY, an uncorrectable one taken from
        // the entry ECC_ERR, and a miss that waited for memory gets the
        // line as written, OKAY. The event is logged either way. When the
        // entry handed its data over, its memory write may or may not read
        // the copy again.
        if (!single && took) begin
          if (last(reader, target).rsp_status != CL2_STATUS_ECC_ERR)
            fail($sformatf("%s: miss answered with status %0d", what, last(reader, target).rsp_status));
        end else if (last(reader, target).rsp_status != CL2_STATUS_OKAY)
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
        // The L2 copy keeps the poisoned word until the line leaves the L2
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
      int passes_before, passes, plain, met;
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
      check_hits("spec_loaded_hit_scrub", t0, t1, 1, plain, met);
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
      int plain, met;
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
      check_hits("spec_loaded_hit_prefetch", t0, t1, 0, plain, met);
      env.finish();
    endtask

    // LOADED HIT WITH SHARED LINES BEING WRITTEN
    // The loaded-hit stream, with one core at a time storing to a stream
    // line and writing it back, so that reads of that line snoop the
    // writer. Hits that meet no snoop or memory write of their line are
    // held to 96 cycles and the others to +met_bound.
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
      int plain, met;
      stream_setup(pool);
      t0 = env.cycle + ramp;
      t1 = t0 + window;
      fork
        streams.hit_stream(pool, ramp + window + 200, 1);
        share_writer(pool, t1 + 200, gap, stores);
      join
      env.wait_idle();

      $display("SPEC_LOADED_HIT_SHARED %0d stores", stores);
      check_hits("spec_loaded_hit_shared", t0, t1, 1, plain, met);
      if (met == 0) fail("no hit met a snoop of its line");
      if (plain == 0) fail("no hit without a snoop in the window");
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

    // PREFETCH FILL ERRORS
    // Core 0 misses at offsets 4, 5 and 6 of a fresh page, so its stream
    // window prefetches 8, 9 and 10, and each of these fills gets SLVERR or
    // DECERR on one or both beats. Every failed fill must log one fill bus
    // error and install nothing, so a later load of the line reads memory
    // and is answered OKAY. In every other round core 1 loads line 9 while
    // its failed prefetch fill is open. A prefetch takes no joined readers,
    // so that load must wait, read memory itself and be answered OKAY.
    task test_spec_pf_fill_error();
      int rounds = arg("rounds", 8);
      longint base = 64'h40_0000 + longint'($urandom_range(255)) * 64;
      int by_code[4];
      int waited = 0;
      if (!env.build.has_prefetch) fail("the build has no prefetcher");
      set_latency(30, 60);
      bring_up();
      env.apb.write(REG_PF_CTRL, pf_ctrl(1, 3, 2));
      for (int round = 0; round < rounds; round++) begin
        longint page = base + round;
        line_t lines[3] = '{page_line(page, 8), page_line(page, 9), page_line(page, 10)};
        bit [1:0] codes[3];
        bit [1:0] beats[3];
        bit open[3] = '{1, 1, 1};
        bit demand = round % 2;
        int left = 3;
        longint start;
        cl2_err_regs regs;
        bit logged = 0;
        string what = $sformatf("round %0d page %h", round, page);

        // The window, with every prefetch fill answered with an error
        train(0, page, '{4, 5});
        clear_errors();
        load(0, page_line(page, 6));
        start = env.cycle;
        while (left > 0 && env.cycle - start < 2000) begin
          foreach (lines[i]) begin
            cl2_axi_read fill = open[i] ? pending_fill(lines[i]) : null;
            if (fill == null) continue;
            codes[i] = (round + i) % 2 ? AXI_DECERR : AXI_SLVERR;
            beats[i] = 2'((round + i) % 3 + 1);
            if (beats[i][0]) fill.resp[0] = codes[i];
            if (beats[i][1]) fill.resp[1] = codes[i];
            by_code[codes[i]]++;
            open[i] = 0;
            left--;
            if (i == 1 && demand) load(1, lines[1], $urandom_range(WORDS - 1));
          end
          env.wait_cycles(1);
        end
        env.wait_idle();
        foreach (lines[i]) if (open[i]) fail($sformatf("%s: no prefetch fill of %h", what, lines[i]));

        // One fill bus error per failed fill
        read_errors(regs);
        if (regs.bus != 3 || regs.corrected != 0 || regs.uncorrectable != 0 || regs.protocol != 0)
          fail($sformatf("%s: counters corrected %0d uncorrectable %0d bus %0d protocol %0d, 3 fill bus errors expected",
                         what, regs.corrected, regs.uncorrectable, regs.bus, regs.protocol));
        if (regs.status[4:0] != 5'h04) fail($sformatf("%s: INT_STATUS %h, the fill bus error bit alone expected", what, regs.status));
        foreach (lines[i])
          if (regs.addr == {lines[i], 6'b0} && regs.info[17:16] == 2'(geom.bank_of(lines[i]))) logged = 1;
        if (!regs.info[0] || regs.info[3:1] != LOG_FILL_BUS || regs.info[15:8] != 0 || !logged)
          fail($sformatf("%s: ERR_INFO %h ERR_ADDR %h, a fill bus error of a prefetched line expected", what, regs.info,
                         regs.addr));

        // The waiting load read memory itself
        if (demand) begin
          if (last(1, lines[1]).rsp_status != CL2_STATUS_OKAY)
            fail($sformatf("%s: load of %h behind its failed prefetch answered %0d", what, lines[1],
                           last(1, lines[1]).rsp_status));
          if (ar_count[lines[1]] != 2)
            fail($sformatf("%s: %0d memory reads of %h, the prefetch and the load expected", what, ar_count[lines[1]],
                           lines[1]));
          waited++;
        end

        // Nothing installed, so each other line is read again
        foreach (lines[i]) begin
          if (i == 1 && demand) continue;
          load(2, lines[i], $urandom_range(WORDS - 1));
          env.wait_idle();
          if (last(2, lines[i]).rsp_status != CL2_STATUS_OKAY)
            fail($sformatf("%s: load of %h after its failed prefetch answered %0d", what, lines[i], last(2, lines[i]).rsp_status));
          if (ar_count[lines[i]] != 2)
            fail($sformatf("%s: %0d memory reads of %h, the prefetch and the load expected", what, ar_count[lines[i]],
                           lines[i]));
        end
        clear_errors();
        evict_all();
      end
      env.apb.write(REG_PF_CTRL, pf_ctrl(0, 1, 1));
      $display("SPEC_PF_FILL_ERROR %0d SLVERR and %0d DECERR prefetch fills, %0d loads waited behind one", by_code[AXI_SLVERR],
               by_code[AXI_DECERR], waited);
      env.finish();
    endtask

    // PREFETCH MEETING WORK ON ITS LINE
    // Core 0 misses at offsets 4, 5 and 6 of a fresh page, so its stream
    // window requests 8, 9 and 10. Lines 8 and 9 each get one kind of work
    // that is still open when the window reaches its bank: an AMO or an I/O
    // partial write waiting for a slow fill, a clean whose memory write is
    // held, a victim entry whose memory write is held, or a dirty L2 copy
    // that another core owns. Line 10 is the control and must be prefetched.
    // A prefetch that meets such work must be dropped, so each target line
    // is read from memory only by its own miss.
    localparam int MEET_AMO = 0;
    localparam int MEET_IO_WRITE = 1;
    localparam int MEET_CLEAN = 2;
    localparam int MEET_VICTIM = 3;
    localparam int MEET_OWNED_DIRTY = 4;

    function string meet_name(int kind);
      case (kind)
        MEET_AMO: return "AMO";
        MEET_IO_WRITE: return "I/O partial write";
        MEET_CLEAN: return "clean";
        MEET_VICTIM: return "victim entry";
        default: return "owned dirty";
      endcase
    endfunction

    function void hold_writes(int port, bit hold);
      env.mems[port].aw_ready_pct = hold ? 0 : 100;
      env.mems[port].w_ready_pct = hold ? 0 : 100;
    endfunction

    // A victim entry frees at its last W beat into the AXI master, which
    // takes two lines ahead of the port. Three dirty lines of the bank
    // evicted while the port holds AW and W fill that path, so the next
    // victim entry of the bank stays open until the port moves. The lines
    // are made dirty before the hold, because waiting for idle hangs while
    // writes are held.
    task automatic write_path_fillers(int bank, ref line_t fillers[$]);
      for (int i = 0; i < 3; i++) begin
        line_t la = fresh_line(bank, i % geom.sets);
        uncached_line(la, 1, (bank + i) % CL2_NCORE);
        fillers.push_back(la);
      end
    endtask

    task test_spec_pf_meet();
      int rounds = arg("rounds", 10);
      longint base = 64'h48_0000 + longint'($urandom_range(255)) * 64;
      int met[5];
      if (!env.build.has_prefetch) fail("the build has no prefetcher");
      set_latency(150, 200);
      env.knobs.drop_on_shared_pct = 0;
      io_setup();
      bring_up();
      env.apb.write(REG_PF_CTRL, pf_ctrl(1, 3, 2));
      for (int round = 0; round < rounds; round++) begin
        longint page = base + round;
        int kinds[2] = '{round % 5, (round + 2) % 5};
        line_t targets[2] = '{page_line(page, 8), page_line(page, 9)};
        line_t control = page_line(page, 10);
        int reads_before[2];
        bit held[2] = '{0, 0};
        cl2_amo_call calls[2];
        word_t olds[2];
        cl2_io_xfer writes[2];
        bit cleaning = 0;
        line_t cleaned;
        bit [31:0] issued_before[4];
        line_t fillers[$] = {};
        bit [1:0] status;
        string what = $sformatf("round %0d page %h, %s on %h and %s on %h", round, page, meet_name(kinds[0]), targets[0],
                                meet_name(kinds[1]), targets[1]);

        // Line states ahead of the training
        foreach (targets[i]) begin
          line_t la = targets[i];
          case (kinds[i])
            MEET_CLEAN, MEET_VICTIM: begin
              uncached_line(la, 1, 3 + i);
              write_path_fillers(geom.bank_of(la), fillers);
            end
            MEET_OWNED_DIRTY: begin
              uncached_line(la, 1, 3 + i);
              store(5 + i, la, $urandom_range(WORDS - 1));
              env.wait_idle();
            end
            default: ;
          endcase
        end
        train(0, page, '{4, 5});
        foreach (targets[i])
          if (kinds[i] inside {MEET_CLEAN, MEET_VICTIM}) begin
            held[i] = 1;
            hold_writes(geom.port_of(targets[i]), 1);
          end
        foreach (fillers[i]) push_out(fillers[i], 7);
        foreach (targets[i])
          if (kinds[i] == MEET_VICTIM) push_out(targets[i], 7);

        // Work left open on the targets, then the miss that triggers the window
        for (int b = 0; b < geom.banks; b++) perf_count(b, PEV_PF_ISSUED, issued_before[b]);
        snoops.delete();
        foreach (targets[i]) reads_before[i] = ar_count.exists(targets[i]) ? ar_count[targets[i]] : 0;
        foreach (targets[i]) begin
          line_t la = targets[i];
          int word = $urandom_range(WORDS - 1);
          case (kinds[i])
            MEET_AMO: begin
              bit size = $urandom_range(1);
              int offset = word * 8 + (size ? 0 : 4 * $urandom_range(1));
              word_t operand = random_operand(round + i);
              word_t new_word;
              olds[i] = predict(la, CL2_AMO_ADD, size, offset, operand, new_word);
              amo(3 + i, la, CL2_AMO_ADD, size, offset, operand, calls[i]);
            end
            MEET_IO_WRITE: begin
              writes[i] = io_burst(1, {la, 6'b0} + 44'(8 * word), 1, 3, AXI_INCR, 6'(40 + i));
              io.push(writes[i]);
            end
            MEET_CLEAN: begin
              cleaning = 1;
              cleaned = la;
              model.clean_begin(la);
              mnt_command(MNT_CLEAN_ADDR, la);
            end
            default: ;
          endcase
        end
        env.wait_cycles(30);
        load(0, page_line(page, 6));
        do env.wait_cycles(1); while (!env.agents[0].idle());
        env.wait_cycles(60);
        foreach (held[i]) if (held[i]) hold_writes(geom.port_of(targets[i]), 0);
        if (cleaning) begin
          mnt_wait(status, what);
          model.clean_end(cleaned);
          if (status != CL2_STATUS_OKAY) fail($sformatf("%s: clean ended with OP_STATUS %0d", what, status));
        end
        env.wait_idle();

        // Each target read only by its own miss, the control prefetched
        for (int b = 0; b < geom.banks; b++) begin
          bit [31:0] issued;
          int expected = geom.bank_of(control) == b;
          perf_count(b, PEV_PF_ISSUED, issued);
          if (issued - issued_before[b] != 32'(expected))
            fail($sformatf("%s: bank %0d took %0d prefetches as misses, %0d expected (control in bank %0d, targets in %0d and %0d)",
                           what, b, issued - issued_before[b], expected, geom.bank_of(control), geom.bank_of(targets[0]),
                           geom.bank_of(targets[1])));
        end
        foreach (targets[i]) begin
          int reads = (ar_count.exists(targets[i]) ? ar_count[targets[i]] : 0) - reads_before[i];
          int expected = kinds[i] inside {MEET_AMO, MEET_IO_WRITE} ? 1 : 0;
          if (reads != expected)
            fail($sformatf("%s: %0d memory reads of %h, %0d expected", what, reads, targets[i], expected));
          case (kinds[i])
            MEET_AMO: expect_call(calls[i], okay_status(), what, olds[i], 1);
            MEET_IO_WRITE:
            if (writes[i].resp[0] != AXI_OKAY) fail($sformatf("%s: I/O write answered %0d", what, writes[i].resp[0]));
            MEET_OWNED_DIRTY: begin
              if (env.agents[5 + i].get_state(targets[i]) != MESI_M) fail({what, ": the owner lost its line"});
              if (snoops_to(targets[i]) != 0) fail({what, ": the owner was snooped"});
            end
            default: ;
          endcase
          met[kinds[i]]++;
        end
        if (!ar_count.exists(control) || ar_count[control] != 1 || requested.exists(control))
          fail($sformatf("%s: control line %h not prefetched once", what, control));

        // Data of the targets through another core
        foreach (targets[i]) begin
          load(2, targets[i], $urandom_range(WORDS - 1));
          env.wait_idle();
          if (last(2, targets[i]).rsp_status != CL2_STATUS_OKAY)
            fail($sformatf("%s: read of %h answered %0d", what, targets[i], last(2, targets[i]).rsp_status));
        end
        evict_all();
      end
      env.apb.write(REG_PF_CTRL, pf_ctrl(0, 1, 1));
      $display("SPEC_PF_MEET targets by kind %p, %0d prefetch fills", met, pf_lines.size());
      env.finish();
    endtask

    // AMO ON A VICTIM ENTRY OR ON THE REQUESTER'S OWN LINE
    // A dirty line is evicted with its memory write held, and an AMO of
    // each operation, size and an unknown code reaches its bank while the
    // victim entry is open. Then a core that owns a line sends an unknown
    // operation for it. Known operations must return the old value and an
    // unknown one UNSUPP with no snoop, no memory read and no change of
    // holder.
    task test_spec_amo_victim();
      int rounds = arg("rounds", 20);
      int known = 0, took = 0;
      set_latency(4, 30);
      bring_up();
      for (int round = 0; round < rounds + 8; round++) begin
        bit owner_case = round >= rounds;
        bit [3:0] op = round / 2 < 9 ? 4'(round / 2) : 4'($urandom_range(15, 9));
        bit size = round % 2;
        int bank = round % geom.banks;
        line_t la = fresh_line(bank, (round / geom.banks) % geom.sets);
        int port = geom.port_of(la);
        int core = round % CL2_NCORE;
        int requester = (core + 3) % CL2_NCORE;
        int word = $urandom_range(WORDS - 1);
        int offset = word * 8 + (size ? 0 : 4 * $urandom_range(1));
        word_t operand = random_operand(round);
        word_t old, new_word;
        bit [1:0] status = op > 8 ? CL2_STATUS_UNSUPP : okay_status();
        mesi_t prior;
        line_t fillers[$] = {};
        int reads_before, reads;
        cl2_amo_call call;
        string what;

        if (owner_case) begin
          if (round % 2) store(requester, la, word);
          else load(requester, la, word);
          env.wait_idle();
          prior = env.agents[requester].get_state(la);
          what = $sformatf("round %0d op %0d size %0d on %h owned %s by the requester", round, op, size, la, prior.name());
          if (prior != (round % 2 ? MESI_M : MESI_E)) fail({what, ": setup did not leave the requester the owner"});
          snoops.delete();
          reads_before = ar_count.exists(la) ? ar_count[la] : 0;
          old = predict(la, op, size, offset, operand, new_word);
          amo(requester, la, op, size, offset, operand, call);
          env.wait_idle();
        end else begin
          what = $sformatf("round %0d op %0d size %0d on %h in a victim entry", round, op, size, la);
          uncached_line(la, 1, core);
          write_path_fillers(bank, fillers);
          hold_writes(port, 1);
          foreach (fillers[i]) push_out(fillers[i], (core + 5) % CL2_NCORE);
          push_out(la, (core + 5) % CL2_NCORE);
          snoops.delete();
          reads_before = ar_count.exists(la) ? ar_count[la] : 0;
          old = predict(la, op, size, offset, operand, new_word);
          amo(requester, la, op, size, offset, operand, call);
          env.wait_cycles(40 + $urandom_range(60));
          hold_writes(port, 0);
          env.wait_idle();
        end

        expect_call(call, status, what, old, 1);
        reads = (ar_count.exists(la) ? ar_count[la] : 0) - reads_before;
        if (!owner_case && op <= 8) begin
          known++;
          if (reads == 0) took++;
        end
        if (op > 8) begin
          if (reads != 0) fail($sformatf("%s: %0d memory reads for an unknown operation", what, reads));
          if (snoops_to(la) != 0) fail({what, ": snoop for an unknown operation"});
          if (owner_case && env.agents[requester].get_state(la) != prior)
            fail($sformatf("%s: requester left in %s", what, env.agents[requester].get_state(la).name()));
        end
        load((requester + 1) % CL2_NCORE, la, word);
        env.wait_idle();
        if (last((requester + 1) % CL2_NCORE, la).rsp_status != CL2_STATUS_OKAY) fail({what, ": later read not OKAY"});
        evict_all();
      end
      model.amo_report();
      $display("SPEC_AMO_VICTIM %0d of %0d AMOs with a known operation took the victim entry's data", took, known);
      expect_no_log("after the AMO rounds");
      env.finish();
    endtask

    // REQUESTS MEETING A BY-ADDRESS OPERATION OF THEIR LINE
    // A dirty line is cleaned, or cleaned and invalidated, with its memory
    // write held, so the operation stays open in its bank. An AMO, an I/O
    // read, an I/O full-line write or an I/O partial write of the line
    // arrives meanwhile. Each must wait for the operation and be answered
    // OKAY with the line's latest data, and the operation must end OKAY with
    // memory holding the line.
    task test_spec_mnt_meet();
      int rounds = arg("rounds", 16);
      set_latency(4, 30);
      env.knobs.drop_on_shared_pct = 0;
      io_setup();
      bring_up();
      env.apb.write(REG_INT_ENABLE, INT_MNT_DONE);
      end_watch = 1;
      for (int round = 0; round < rounds; round++) begin
        bit [2:0] op = round % 2 ? MNT_CLEAN_INV_ADDR : MNT_CLEAN_ADDR;
        int kind = (round / 2) % 4;
        int bank = round % geom.banks;
        line_t la = fresh_line(bank, (round / geom.banks) % geom.sets);
        int port = geom.port_of(la);
        int core = round % CL2_NCORE;
        int word = $urandom_range(WORDS - 1);
        int delay = 16 + $urandom_range(16);
        cl2_amo_call call;
        word_t old, new_word;
        cl2_io_xfer xfer = null;
        line_t fillers[$] = {};
        bit [1:0] status;
        string kind_name;
        string what;

        case (kind)
          0: kind_name = "AMO";
          1: kind_name = "I/O read";
          2: kind_name = "I/O full-line write";
          default: kind_name = "I/O partial write";
        endcase
        what = $sformatf("round %0d, %s of %h met by a %s %0d cycles after the command", round, mnt_name(op), la, kind_name,
                         delay);
        uncached_line(la, 1, core);
        write_path_fillers(bank, fillers);
        hold_writes(port, 1);
        foreach (fillers[i]) push_out(fillers[i], (core + 6) % CL2_NCORE);
        model.clean_begin(la);
        fork
          mnt_checked(op, la, 0, status, what);
          begin
            env.wait_cycles(delay);
            case (kind)
              0: begin
                bit size = $urandom_range(1);
                int offset = word * 8 + (size ? 0 : 4 * $urandom_range(1));
                word_t operand = random_operand(round);
                old = predict(la, 4'(round % 9), size, offset, operand, new_word);
                amo((core + 2) % CL2_NCORE, la, 4'(round % 9), size, offset, operand, call);
              end
              1: xfer = io_burst(0, {la, 6'b0}, 2, 5, AXI_INCR, 6'(round % 16));
              2: xfer = full_line_write(la, 6'(40 + round % 8));
              default: xfer = io_burst(1, {la, 6'b0} + 44'(8 * word), 1, 3, AXI_INCR, 6'(48 + round % 8));
            endcase
            if (xfer != null) io.push(xfer);
            env.wait_cycles(80);
            hold_writes(port, 0);
          end
        join
        env.wait_idle();
        model.clean_end(la);

        if (status != CL2_STATUS_OKAY) fail($sformatf("%s: OP_STATUS %0d", what, status));
        if (kind == 0) expect_call(call, okay_status(), what, old, 1);
        else
          foreach (xfer.resp[i])
            if (xfer.resp[i] != AXI_OKAY) fail($sformatf("%s: I/O response %0d on beat %0d", what, xfer.resp[i], i));
        load((core + 4) % CL2_NCORE, la, word);
        env.wait_idle();
        if (last((core + 4) % CL2_NCORE, la).rsp_status != CL2_STATUS_OKAY) fail({what, ": later read not OKAY"});
        evict_all();
      end
      end_watch = 0;
      end_report("operations met by requests of their line");
      io.report();
      env.finish();
    endtask

    // I/O PARTIAL WRITE ON A CORRECTED WORD
    // One bit is flipped in a word of a line that no L1 holds, and an I/O
    // partial write then merges into the line, into that word or another
    // one. The write must be answered OKAY, one corrected error logged with
    // the line and syndrome, and the merged line written back with fresh
    // check bits, so a later read logs nothing.
    task test_spec_io_merge_ecc();
      set_latency(4, 30);
      io_setup();
      bring_up();
      need_ecc();
      for (int round = 0; round < arg("rounds", 12); round++) begin
        int core = round % CL2_NCORE;
        line_t la = fresh_line(round % geom.banks, (round / geom.banks) % geom.sets);
        int word = $urandom_range(WORDS - 1);
        int written = round % 2 ? word : (word + 1 + $urandom_range(WORDS - 2)) % WORDS;
        int position = random_position(round);
        bit [7:0] syndrome = cl2_ecc_injector::syndrome_of('{position});
        cl2_io_xfer xfer = io_burst(1, {la, 6'b0} + 44'(8 * written), 1, 3, AXI_INCR, 6'(32 + round % 16));
        int way;
        string what = $sformatf("round %0d line %h, bit %0d of word %0d flipped, %s written", round, la, position, word,
                                written == word ? "that word" : $sformatf("word %0d", written));

        uncached_line(la, round % 3 == 0, core);
        way = find_way(la);
        clear_errors();
        ecc.flip(la, way, word, position);
        io_run(xfer);
        env.wait_idle();
        if (xfer.resp[0] != AXI_OKAY) fail($sformatf("%s: I/O write answered %0d", what, xfer.resp[0]));
        expect_log(what, LOG_ECC_CORR, la, syndrome);
        expect_counts(what, 1, 0);
        way = find_way(la);
        for (int w = 0; w < WORDS; w++)
          if (ecc.stored_syndrome(la, way, w) != 0) fail($sformatf("%s: word %0d not written with fresh check bits", what, w));

        clear_errors();
        load((core + 1) % CL2_NCORE, la, word);
        env.wait_idle();
        if (last((core + 1) % CL2_NCORE, la).rsp_status != CL2_STATUS_OKAY) fail({what, ": later read not OKAY"});
        expect_no_log({what, ", later read"});
        evict_all();
      end
      io.report();
      env.finish();
    endtask

    // RESET WITH THE MEMORY SIDE HELD
    // Reset comes while the memory side holds work open in every unit that
    // can carry it. Odd rounds hold AW and W while a flush walks over dirty
    // lines, so bank writes wait for the AXI masters. Even rounds delay
    // every B while a clean waits for its write fence. Loads of fresh lines
    // against slow R beats keep AXI reads open in both. After release the
    // registers must read their reset values, INIT_DONE must come in time,
    // and the traffic that follows must match the model.
    task test_spec_reset_units();
      line_t pool[$];
      int rounds = arg("rounds", 4);
      io_setup();
      streams = new(env);
      bring_up();
      env.make_pool(pool, arg("pool", 64), geom.sets, geom.banks);
      for (int round = 0; round < rounds; round++) begin
        bit writes_held = round % 2;
        line_t cleaned = fresh_line(round % geom.banks, round % geom.sets);
        longint release_cycle;
        int reads_open = 0;
        bit [31:0] value;

        // Dirty lines in the L2 that no L1 holds
        set_latency(10, 40);
        env.random_traffic(pool, 40, 60, 20);
        env.wait_idle();
        evict_all();
        uncached_line(cleaned, 1, round % CL2_NCORE);

        // Slow memory, then loads and the maintenance work
        set_latency(300, 400);
        foreach (env.mems[p])
          if (writes_held) hold_writes(p, 1);
          else env.memory_at_b.b_delay[p] = 400;
        foreach (env.agents[c]) load(c, fresh_line(c % geom.banks, (c / geom.banks) % geom.sets));
        if (writes_held) env.apb.write(REG_FLUSH_CTRL, 32'h1);
        else mnt_command(MNT_CLEAN_ADDR, cleaned);
        env.wait_cycles(60 + $urandom_range(60));

        env.apb.read(REG_MNT_STATUS, value);
        foreach (env.mems[p]) reads_open += env.mems[p].reads.size();
        $display("[%0d] SPEC_RESET_UNITS round %0d: reset with %s, MNT_STATUS %h, %0d reads open", env.cycle, round,
                 writes_held ? "AW and W held" : "B delayed", value, reads_open);
        if (value[1:0] == 0) fail($sformatf("round %0d: no operation or flush running at the reset", round));
        if (reads_open == 0) fail($sformatf("round %0d: no memory read open at the reset", round));
        env.reset_block(2 + round);
        release_cycle = env.cycle;
        foreach (env.mems[p]) begin
          hold_writes(p, 0);
          env.memory_at_b.b_delay[p] = 0;
        end
        set_latency(10, 40);

        // Reset values and traffic against the model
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

    // PREFETCH UNDER MIXED TRAFFIC
    // Every core runs strides and streams over a few pages with its
    // prefetcher on, mixed with stores, evictions and AMOs to the same
    // pages, while the I/O port reads and writes lines of those pages and
    // cleans by address run one after another. The pages hold more lines
    // than a small geometry caches, so prefetches keep meeting fills,
    // victim entries, AMOs, I/O writes and cleans of their lines.
    task test_spec_pf_mix();
      int pages_used = arg("pages", 2);
      longint first_page = 64'h70_0000 + longint'($urandom_range(255)) * 8;
      int ops = arg("ops", 400);
      int position[CL2_NCORE];
      int step[CL2_NCORE];
      int page_of[CL2_NCORE];
      int issued[CL2_NCORE];
      int operations = 0;
      int bursts = 0;
      bit traffic_done = 0;
      bit more;
      if (!env.build.has_prefetch) fail("the build has no prefetcher");
      set_latency(2, 80);
      env.knobs.evict_permille = 4;
      env.knobs.credit_delay = 2;
      env.knobs.ack_delay = 3;
      env.knobs.snoop_delay = 2;
      env.knobs.drop_on_shared_pct = 20;
      io_setup();
      bring_up();
      for (int c = 0; c < CL2_NCORE; c++) begin
        env.apb.write(REG_PF_CTRL + 12'(4 * c), pf_ctrl(1, $urandom_range(7, 1), $urandom_range(4, 1)));
        page_of[c] = $urandom_range(pages_used - 1);
        position[c] = $urandom_range(63);
        step[c] = $urandom_range(1) ? 1 : -1;
      end
      env.apb.write(REG_INT_ENABLE, INT_MNT_DONE);
      end_watch = 1;
      fork
        // Core streams, stores, evictions and AMOs
        begin
          do begin
            more = 0;
            foreach (env.agents[c]) begin
              if (issued[c] >= ops) continue;
              more = 1;
              if (env.agents[c].ops.size() < 3 && $urandom_range(1) == 0) begin
                int roll = $urandom_range(99);
                op_kind_t kind = OP_LOAD;
                line_t la;
                if (roll < 70) begin
                  if ($urandom_range(99) < 5) begin
                    int strides[$] = '{1, -1, 2, 3, -2};
                    step[c] = strides[$urandom_range(strides.size() - 1)];
                  end
                  position[c] += step[c];
                  if (position[c] < 0 || position[c] > 63) begin
                    page_of[c] = (page_of[c] + 1) % pages_used;
                    position[c] = step[c] > 0 ? 0 : 63;
                  end
                  la = page_line(first_page + page_of[c], position[c]);
                end else begin
                  la = page_line(first_page + $urandom_range(pages_used - 1), $urandom_range(63));
                  if (roll < 80 && env.build.has_atomics) kind = OP_AMO;
                  else if (roll < 90) kind = OP_STORE;
                  else kind = OP_EVICT;
                end
                env.agents[c].push(l1_op(kind, la, $urandom_range(WORDS - 1)));
                issued[c]++;
              end
            end
            env.wait_cycles(1);
          end while (more);
          traffic_done = 1;
        end

        // I/O bursts on the same pages
        while (!traffic_done) begin
          bit write = $urandom_range(1);
          line_t la = page_line(first_page + $urandom_range(pages_used - 1), $urandom_range(63));
          io.push(io_gen.make(write, la, 6'($urandom_range(3) + (write ? 32 : 0))));
          bursts++;
          env.wait_cycles($urandom_range(40, 10));
        end

        // Cleans by address, one at a time
        while (!traffic_done) begin
          bit [2:0] op = $urandom_range(1) ? MNT_CLEAN_INV_ADDR : MNT_CLEAN_ADDR;
          line_t la = page_line(first_page + $urandom_range(pages_used - 1), $urandom_range(63));
          bit [1:0] status;
          string what = $sformatf("operation %0d, %s of %h", operations, mnt_name(op), la);
          env.wait_cycles($urandom_range(30));
          model.clean_begin(la);
          mnt_checked(op, la, 0, status, what);
          model.clean_end(la);
          if (status != CL2_STATUS_OKAY) fail($sformatf("%s: OP_STATUS %0d", what, status));
          operations++;
        end
      join
      env.wait_idle();
      end_watch = 0;
      foreach (env.agents[c]) env.apb.write(REG_PF_CTRL + 12'(4 * c), pf_ctrl(0, 1, 1));
      end_report("cleans under prefetch traffic");
      io.report();
      $display("SPEC_PF_MIX %0d prefetch fills, %0d I/O bursts, %0d cleans", pf_lines.size(), bursts, operations);
      if (pf_lines.size() == 0) fail("no prefetch fill in the run");
      if (operations < 20) fail("too few cleans in the run");
      env.finish();
    endtask
