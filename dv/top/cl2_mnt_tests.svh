    // REGISTERS AND EVENTS
    localparam bit [11:0] REG_ERR_OVERFLOW = 12'h0A0;
    localparam bit [11:0] REG_PF_CTRL = 12'h200;
    localparam bit [11:0] REG_PF_THRESHOLD = 12'h220;
    localparam bit [11:0] REG_PERF_CTRL = 12'h400;
    localparam bit [11:0] REG_PERF_CORE_REQ = 12'h480;
    localparam bit [11:0] REG_PERF_AXI_RD = 12'h4C0;
    localparam bit [11:0] REG_PERF_AXI_WR = 12'h4C8;
    localparam bit [11:0] REG_PERF_BANK = 12'h600;
    localparam int PEV_HIT = 0;
    localparam int PEV_MISS = 1;
    localparam int PEV_EVICT = 2;
    localparam int PEV_DIRTY_WB = 3;
    localparam int PEV_SNOOP = 4;
    localparam int PEV_FORWARD = 5;
    localparam int PEV_WP_RIGHT = 6;
    localparam int PEV_WP_WRONG = 7;
    localparam int PEV_MSHR_FULL = 8;
    localparam int PEV_PF_ISSUED = 9;
    localparam int PEV_PF_HIT = 10;
    localparam int PEV_ECC_CORR = 11;
    localparam int PEV_ECC_UNCORR = 12;
    localparam int PEV_COUNT = 13;

    // MAINTENANCE
    static function string mnt_name(bit [2:0] op);
      case (op)
        MNT_CLEAN_ADDR: return "clean by address";
        MNT_CLEAN_INV_ADDR: return "clean and invalidate by address";
        MNT_CLEAN_WAY: return "clean by way";
        MNT_CLEAN_INV_WAY: return "clean and invalidate by way";
        default: return $sformatf("operation %0d", op);
      endcase
    endfunction

    task automatic mnt_command(bit [2:0] op, line_t la, int way = 0, bit refused = 0);
      cmd_line = la;
      cmd_way = way;
      if (op[1]) begin
        bit [31:0] row = 0;
        row[3:0] = 4'(way);
        row[19:4] = 16'(geom.set_of(la));
        row[25:24] = 2'(geom.bank_of(la));
        env.apb.write(REG_MNT_ROW, row);
      end else begin
        env.apb.write(REG_MNT_ADDR_LO, {la[25:0], 6'b0});
        env.apb.write(REG_MNT_ADDR_HI, {20'h0, la[37:26]});
      end
      env.apb.write(REG_MNT_CMD, {29'h0, op}, refused);
    endtask

    // Waits for the end of the running operation and takes its status
    task automatic mnt_wait(output bit [1:0] status, input string what, input int limit = 40000);
      bit [31:0] value;
      longint start = env.cycle;
      do begin
        env.apb.read(REG_MNT_STATUS, value);
        if (env.cycle - start > limit) fail({what, ": maintenance operation never ended"});
      end while (value[0]);
      status = value[5:4];
      env.apb.read(REG_INT_STATUS, value);
      if (!value[5]) fail({what, ": INT_STATUS maintenance-done bit not set"});
      env.apb.write(REG_INT_STATUS, INT_MNT_DONE);
    endtask

    // A clean leaves the line in the L2 and its sharers in place after a
    // memory write, which the model otherwise takes for an eviction
    function void keep_sharers(line_t la);
      cl2_line_record record = model.line(la);
      foreach (record.backinv_due[c]) record.backinv_due[c] = 0;
    endfunction

    // Each operation on a line absent, clean or dirty in the L2 only, shared
    // by two cores, exclusive or modified in one
    task test_mnt_ops();
      int cases = 0;
      set_latency(4, 30);
      env.knobs.drop_on_shared_pct = 0;
      bring_up();
      for (int round = 0; round < 48; round++) begin
        bit [2:0] op = 3'(round % 4);
        int state = (round / 4) % 6;
        bit invalidate = op[0];
        int first = round % CL2_NCORE;
        int second = (round + 3) % CL2_NCORE;
        int bank = round % geom.banks;
        int set = (round / 2) % geom.sets;
        line_t la = fresh_line(bank, set);
        int word = $urandom_range(WORDS - 1);
        int way;
        mesi_t prior[CL2_NCORE];
        int writes_before, snoop_data_before, writes, expected_writes;
        bit [1:0] status;
        string what = $sformatf("round %0d %s line %h state %0d", round, mnt_name(op), la, state);

        // A snoop that returns data sets the L2 dirty bit, in the setup as
        // well as in the operation, and the line must then be written.
        snoop_data_before = model.stat_snoop_data;
        case (state)
          1: uncached_line(la, 0, first);
          2: uncached_line(la, 1, first);
          3: begin
            load(first, la, word);
            env.wait_idle();
            load(second, la, word);
          end
          4: load(first, la, word);
          5: store(first, la, word);
          default: ;
        endcase
        env.wait_idle();
        foreach (prior[c]) prior[c] = env.agents[c].get_state(la);
        way = ecc.way_of(la);
        if (state != 0 && way < 0) fail({what, ": line not in the L2 after its setup"});
        if (way < 0) way = ecc.free_way(bank, set);
        if (way < 0) fail({what, ": no free way in the set"});

        snoops.delete();
        writes_before = memory_writes();
        mnt_command(op, la, way);
        mnt_wait(status, what);
        env.wait_idle();
        if (status != CL2_STATUS_OKAY) fail($sformatf("%s: OP_STATUS %0d", what, status));
        if (!invalidate) keep_sharers(la);

        // Snoops and L1 states
        foreach (prior[c]) begin
          int expected = invalidate ? (prior[c] != MESI_I) : (prior[c] inside {MESI_E, MESI_M});
          mesi_t wanted = (invalidate || prior[c] == MESI_I) ? MESI_I : MESI_S;
          if (snoops_to(la, c) != expected ||
              snoops_to(la, c, invalidate ? CL2_SNP_INVALIDATE : CL2_SNP_SHARED) != expected)
            fail($sformatf("%s: core %0d in %s got %0d snoops", what, c, prior[c].name(), snoops_to(la, c)));
          if (env.agents[c].get_state(la) != wanted)
            fail($sformatf("%s: core %0d in %s, %s expected", what, c, env.agents[c].get_state(la).name(), wanted.name()));
        end

        // Memory and tags
        expected_writes = (state == 2 || state == 5 || model.stat_snoop_data > snoop_data_before);
        writes = memory_writes() - writes_before;
        if (writes != expected_writes) fail($sformatf("%s: %0d memory writes, %0d expected", what, writes, expected_writes));
        if (model.memory_value(la) != model.latest(la)) fail({what, ": memory does not hold the latest data"});
        if (invalidate && ecc.way_of(la) != -1) fail({what, ": line still in the L2"});
        if (!invalidate && state != 0 && ecc.way_of(la) != way) fail({what, ": line left its way"});

        // A cleaned line is clean: its eviction writes nothing
        if (!invalidate && state != 0) begin
          evict_all();
          evict_from_l2(la, writes);
          if (writes != 0) fail($sformatf("%s: %0d memory writes evicting the cleaned line", what, writes));
        end
        evict_all();
        cases++;
      end
      $display("maintenance cases %0d", cases);
      expect_no_log("after the maintenance operations");
      env.finish();
    endtask

    // Operations on a line in the victim buffer, under a back-invalidation,
    // with a miss in flight, and with an uncorrectable word. With +by_way=1
    // the by-way operations go to the row the line had, or the row the miss
    // was given, and must also wait for the write of a victim of the set.
    task test_mnt_corner();
      bit by_way = arg("by_way", 0);
      set_latency(4, 30);
      env.knobs.drop_on_shared_pct = 0;
      bring_up();
      if (by_way) env.apb.write(REG_INT_ENABLE, 32'h1F | INT_MNT_DONE);
      for (int round = 0; round < 16; round++) begin
        int kind = round % 4;
        bit [2:0] op = {1'b0, by_way, 1'(round / 4 % 2)};
        int bank = round % geom.banks;
        int set = round % geom.sets;
        line_t la = fresh_line(bank, set);
        line_t other = fresh_line(bank, set);
        int port = geom.port_of(la);
        int word = $urandom_range(WORDS - 1);
        int way, guard;
        bit [1:0] status;
        string what = $sformatf("round %0d kind %0d %s line %h", round, kind, mnt_name(op), la);

        case (kind)
          0, 1: begin
            // Victim entry waiting for its write, or for the back-invalidation of core 2
            if (kind == 0) uncached_line(la, 1, 1);
            else begin
              store(2, la, word);
              env.wait_idle();
              env.knobs.snoop_delay = 60;
            end
            way = find_way(la);
            env.mems[port].aw_ready_pct = 0;
            env.apb.write(REG_PART_MASK_CORE + 12'(4 * 7), 32'(1) << way);
            load(7, other);
            guard = 0;
            while (!(kind == 0 ? env.mems[port].vif.awvalid : env.agents[2].snoops.size() > 0) && guard++ < 400)
              env.wait_cycles(1);
            if (guard >= 400) fail({what, ": the eviction never started"});
            irq_rise = -1;
            mnt_command(op, la, way);
            env.wait_cycles(30);
            env.mems[port].aw_ready_pct = 100;
            mnt_wait(status, what);
            env.wait_idle();
            env.knobs.snoop_delay = 0;
            env.apb.write(REG_PART_MASK_CORE + 12'(4 * 7), 0);
            if (status != CL2_STATUS_OKAY) fail($sformatf("%s: OP_STATUS %0d", what, status));
            if (ecc.way_of(la) != -1) fail({what, ": evicted line back in the L2"});
            if (by_way && !op[0]) keep_sharers(other);
            if (by_way) begin
              longint answered = env.memory_at_b.last_b(la);
              if (answered < 0) fail({what, ": the victim was never written"});
              if (irq_rise - 1 <= answered)
                fail($sformatf("%s: ended at %0d, the B of the victim of its set at %0d", what, irq_rise - 1, answered));
              if (env.memory_at_b.value(la, irq_rise - 1) != model.latest(la))
                fail($sformatf("%s: memory as of B does not hold the victim at the end", what));
            end
          end
          2: begin
            // Miss in flight
            set_latency(150, 200);
            if (by_way) begin
              way = ecc.free_way(bank, set);
              if (way < 0) fail({what, ": no free way in the set"});
              env.apb.write(REG_PART_MASK_CORE + 12'(4 * 3), 32'(1) << way);
            end
            load(3, la, word);
            guard = 0;
            while (!fill_requested(la) && guard++ < 400) env.wait_cycles(1);
            mnt_command(op, la, way);
            mnt_wait(status, what);
            env.wait_idle();
            set_latency(4, 30);
            env.apb.write(REG_PART_MASK_CORE + 12'(4 * 3), 0);
            if (status != CL2_STATUS_OKAY) fail($sformatf("%s: OP_STATUS %0d", what, status));
            if (last(3, la).rsp_status != CL2_STATUS_OKAY) fail({what, ": the miss was not answered OKAY"});
            if (!op[0]) keep_sharers(la);
          end
          default: begin
            // Dirty line with an uncorrectable word: written as read, ECC_ERR
            line_data_t as_read;
            bit [7:0] syndrome;
            int positions[$];
            if (!env.build.has_ecc) continue;
            uncached_line(la, 1, 4);
            way = find_way(la);
            positions = '{$urandom_range(31), 32 + $urandom_range(31)};
            foreach (positions[i]) ecc.flip(la, way, word, positions[i]);
            syndrome = cl2_ecc_injector::syndrome_of(positions);
            as_read = ecc.stored_data(la, way);
            model.line(la).latest = as_read;
            model.ecc_bad[la] = 1;
            clear_errors();
            mnt_command(op, la, way);
            mnt_wait(status, what);
            env.wait_idle();
            if (status != CL2_STATUS_ECC_ERR) fail($sformatf("%s: OP_STATUS %0d, ECC_ERR expected", what, status));
            if (model.memory_value(la) != as_read) fail({what, ": memory does not hold the line as read"});
            expect_log(what, LOG_ECC_UNCORR, la, syndrome);
            if (!op[0]) begin
              // The clean line keeps its error, and leaves without a write
              int writes;
              evict_from_l2(la, writes);
              if (writes != 0) fail($sformatf("%s: %0d writes evicting the cleaned line", what, writes));
            end
            model.ecc_bad.delete(la);
            clear_errors();
          end
        endcase
        if (model.memory_value(la) != model.latest(la) && kind != 2)
          fail({what, ": memory does not hold the latest data"});
        load(5, la, word);
        env.wait_idle();
        evict_all();
      end
      env.finish();
    endtask

    function bit fill_requested(line_t la);
      cl2_axi_memory mem = env.mems[geom.port_of(la)];
      foreach (mem.reads[i]) if (mem.reads[i].line == la) return 1;
      if (mem.current != null && mem.current.line == la) return 1;
      foreach (mem.completed[i]) if (mem.completed[i].line == la) return 1;
      return 0;
    endfunction

    // Refused commands: unknown operations, a command while one runs or a
    // flush runs. A refused command has no effect.
    task test_mnt_busy();
      bit [31:0] value;
      bit [1:0] status;
      line_t la, held;
      int port;
      set_latency(4, 30);
      env.knobs.drop_on_shared_pct = 0;
      bring_up();
      for (int op = 4; op < 8; op++) env.apb.write(REG_MNT_CMD, 32'(op), 1);
      env.apb.read(REG_MNT_CMD, value);
      if (value != 0) fail($sformatf("MNT_CMD reads %h", value));
      env.apb.read(REG_FLUSH_CTRL, value);
      if (value != 0) fail($sformatf("FLUSH_CTRL reads %h", value));
      env.apb.read(REG_MNT_STATUS, value);
      if (value[1:0] != 0) fail($sformatf("MNT_STATUS %h when idle", value));

      for (int round = 0; round < 4; round++) begin
        la = fresh_line(round % geom.banks, round % geom.sets);
        held = fresh_line((round + 1) % geom.banks, (round + 1) % geom.sets);
        port = geom.port_of(la);
        uncached_line(la, 1, 0);
        load(4, held);
        env.wait_idle();

        // The write of the first operation is held back by memory
        env.mems[port].aw_ready_pct = 0;
        mnt_command(MNT_CLEAN_INV_ADDR, la);
        env.apb.read(REG_MNT_STATUS, value);
        if (value[1:0] != 2'b01) fail($sformatf("MNT_STATUS %h while an operation runs", value));
        snoops.delete();
        env.apb.write(REG_MNT_ROW, {6'h0, 2'(geom.bank_of(held)), 4'h0, 16'(geom.set_of(held)), 4'(ecc.way_of(held))});
        env.apb.write(REG_MNT_CMD, {29'h0, round[0] ? MNT_CLEAN_INV_WAY : MNT_CLEAN_WAY}, 1);
        env.apb.write(REG_FLUSH_CTRL, 32'h1, 1);
        env.wait_cycles(40);
        env.mems[port].aw_ready_pct = 100;
        mnt_wait(status, "first operation");
        env.wait_idle();
        if (status != CL2_STATUS_OKAY) fail($sformatf("OP_STATUS %0d", status));
        if (snoops_to(held) != 0 || env.agents[4].get_state(held) != MESI_E) fail("a refused command reached its line");
        env.apb.read(REG_FLUSH_PROGRESS, value);
        evict_all();
      end

      // Commands during a flush
      for (int i = 0; i < 16; i++) uncached_line(fresh_line(i % geom.banks, i % geom.sets), i % 2, i % CL2_NCORE);
      env.apb.write(REG_FLUSH_CTRL, 32'h1);
      env.apb.read(REG_MNT_STATUS, value);
      if (value[1:0] != 2'b11) fail($sformatf("MNT_STATUS %h during a flush", value));
      env.apb.write(REG_MNT_CMD, {29'h0, MNT_CLEAN_ADDR}, 1);
      env.apb.write(REG_FLUSH_CTRL, 32'h1, 1);
      do env.apb.read(REG_MNT_STATUS, value); while (value[0]);
      if (value[1] || value[6]) fail($sformatf("MNT_STATUS %h after the flush", value));
      env.apb.read(REG_INT_STATUS, value);
      if (!value[6] || value[5]) fail($sformatf("INT_STATUS %h after a flush and refused commands", value));
      env.apb.read(REG_FLUSH_PROGRESS, value);
      if (value != geom.banks * geom.sets) fail($sformatf("FLUSH_PROGRESS %0d at the end", value));
      env.finish();
    endtask

    // Commands from the first cycle after reset are refused until the tags
    // are initialized, a flush then writes nothing, and a reset in the middle
    // of a flush leaves nothing behind that writes memory
    task test_mnt_reset();
      bit [31:0] value;
      bit slverr;
      int writes;
      longint release_cycle;
      line_t pool[$];
      env.start();
      release_cycle = env.cycle;
      writes = memory_writes();
      model.amo_checks = 1;
      model.amo_unit = env.build.has_atomics;
      fork
        watch();
      join_none
      refuse_until_init(release_cycle);
      env.wait_credits();

      // Nothing is cached, so neither the commands tried during tag
      // initialization nor a flush write memory
      run_flush("flush after reset");
      if (memory_writes() != writes) fail("memory written between reset and the end of the first flush");

      // Reset in the middle of a flush under traffic
      env.make_pool(pool, 64, geom.sets < 8 ? geom.sets : 8, geom.banks);
      for (int round = 0; round < 2; round++) begin
        fork
          begin
            fork
              env.random_traffic(pool, 300);
              begin
                env.wait_cycles(400);
                env.apb.write(REG_FLUSH_CTRL, 32'h1);
                env.wait_cycles(20 + $urandom_range(200));
              end
            join_any
            disable fork;
          end
        join
        env.reset_block(3);
        release_cycle = env.cycle;
        writes = memory_writes();
        refuse_until_init(release_cycle);
        env.wait_credits();
        env.wait_cycles(50);
        if (memory_writes() != writes) fail("memory written after a reset that hit a flush");
        env.random_traffic(pool, 100);
        env.wait_idle();
        run_flush("flush after a reset in a flush");
      end
      env.finish();
    endtask

    task automatic refuse_until_init(longint release_cycle);
      bit [31:0] value;
      bit slverr;
      int refused = 0;
      do begin
        env.apb.read(REG_STATUS, value);
        if (value[0]) break;
        env.apb.read(REG_MNT_STATUS, value);
        if (!value[0]) fail($sformatf("MNT_STATUS %h before INIT_DONE", value));
        // The tags take SETS cycles from cycle R, so a write completed before then must be refused
        env.apb.access(1, REG_MNT_CMD, {29'h0, MNT_CLEAN_INV_WAY}, value, slverr);
        if (!slverr && env.cycle < release_cycle + geom.sets) fail("maintenance command taken before INIT_DONE");
        refused += slverr;
        env.apb.access(1, REG_FLUSH_CTRL, 32'h1, value, slverr);
        if (!slverr && env.cycle < release_cycle + geom.sets) fail("flush taken before INIT_DONE");
        refused += slverr;
      end while (env.cycle < release_cycle + 4 * geom.sets + 100);
      env.apb.read(REG_STATUS, value);
      if (!value[0]) fail("INIT_DONE never rose");
      $display("%0d commands refused after reset", refused);
      if (refused == 0) fail("no command was tried before INIT_DONE");
      // A command accepted by the loop may still run
      do begin
        env.apb.read(REG_MNT_STATUS, value);
        if (env.cycle > release_cycle + 100000) fail("a command taken after INIT_DONE never ended");
      end while (value[0]);
      env.apb.write(REG_INT_STATUS, 32'h7F);
    endtask

    // Starts a flush and follows FLUSH_PROGRESS to the end
    task automatic run_flush(string what, input int limit = 200000);
      bit [31:0] value, progress;
      bit [31:0] last = 0;
      longint start = env.cycle;
      int total = geom.banks * geom.sets;
      int reads = 0;
      env.apb.write(REG_FLUSH_CTRL, 32'h1);
      do begin
        env.apb.read(REG_FLUSH_PROGRESS, progress);
        if (progress < last || progress > total)
          fail($sformatf("%s: FLUSH_PROGRESS %0d after %0d (of %0d)", what, progress, last, total));
        last = progress;
        env.apb.read(REG_MNT_STATUS, value);
        reads++;
        if (env.cycle - start > limit) fail({what, ": flush never ended"});
      end while (value[1]);
      if (value[0] || value[6]) fail($sformatf("%s: MNT_STATUS %h at the end", what, value));
      env.apb.read(REG_FLUSH_PROGRESS, progress);
      if (progress != total) fail($sformatf("%s: FLUSH_PROGRESS %0d at the end, %0d expected", what, progress, total));
      env.apb.read(REG_INT_STATUS, value);
      if (!value[6]) fail($sformatf("%s: INT_STATUS %h, flush-done bit not set", what, value));
      env.apb.write(REG_INT_STATUS, INT_FLUSH_DONE);
      $display("%s: %0d cycles, progress read %0d times", what, env.cycle - start, reads);
    endtask

    // Flush under random traffic from every core
    task test_flush_random();
      line_t pool[$];
      int ops = arg("ops", 600);
      int bursts = arg("io_bursts", 0);
      int sent = 0;
      bit traffic_done = 0;
      set_latency(2, 60);
      env.knobs.evict_permille = 4;
      env.knobs.credit_delay = 2;
      env.knobs.ack_delay = 3;
      env.knobs.snoop_delay = 2;
      env.knobs.drop_on_shared_pct = 20;
      flush_strict = arg("strict", 0);
      if (bursts > 0) begin
        io_setup();
        io.w_early_pct = 20;
      end
      bring_up();
      env.apb.write(REG_INT_ENABLE, INT_FLUSH_DONE);
      env.make_pool(pool, arg("pool", 64), geom.sets < 8 ? geom.sets : 8, geom.banks);
      flush_watch = 1;
      fork
        begin
          env.random_traffic(pool, ops, 35, 8, env.build.has_atomics ? arg("amo_pct", 0) : 0);
          traffic_done = 1;
        end
        while (sent < bursts && !traffic_done) begin
          bit write = $urandom_range(1);
          io.push(io_gen.make(write, pool[$urandom_range(pool.size() - 1)], 6'($urandom_range(3) + (write ? 32 : 0))));
          sent++;
          env.wait_cycles($urandom_range(2 * ops / (bursts > 0 ? bursts : 1)));
        end
        for (int round = 0; round < arg("flushes", 2); round++) begin
          env.wait_cycles(arg("flush_at", 600));
          flush_started = 0;
          flush_checked = 0;
          run_flush($sformatf("flush %0d", round));
          if (!flush_checked) fail("irq did not rise at the end of the flush");
          $display("flush %0d: %0d lines checked against memory, %0d untouched checked gone", round, flush_lines_checked,
                   flush_untouched);
        end
      join
      flush_watch = 0;
      env.wait_idle();
      end_report("flushes");
      if (flush_lines_checked == 0) fail("no dirty line to check after the flushes");
      if (flush_strict && flush_untouched == 0) fail("no untouched line to check after the flushes");
      if (bursts > 0) begin
        io.report();
        if (io.reads_done + io.writes_done != sent) fail("I/O bursts missing");
        if (env.build.has_io && model.stat_io_words_written == 0) fail("no I/O write during the run");
      end
      env.finish();
    endtask

    // Flush with no traffic: every dirty line written once, nothing cached after
    task test_flush_idle();
      int dirty = 0, exclusive = 0, writes;
      line_t lines[$];
      bit [31:0] value;
      set_latency(4, 30);
      env.knobs.drop_on_shared_pct = 0;
      bring_up();
      env.apb.write(REG_INT_ENABLE, INT_FLUSH_DONE);
      for (int i = 0; i < 64; i++) begin
        line_t la = fresh_line(i % geom.banks, (7 * i) % geom.sets);
        int core = i % CL2_NCORE;
        lines.push_back(la);
        case (i % 5)
          0: uncached_line(la, 0, core);
          1: uncached_line(la, 1, core);
          2: store(core, la, i % WORDS);
          3: load(core, la);
          default: begin
            load(core, la);
            env.wait_idle();
            load((core + 1) % CL2_NCORE, la);
          end
        endcase
        // An exclusive copy may be written, and one that answers the second
        // reader's snoop with its data leaves the L2 copy dirty.
        if (i % 5 >= 3) exclusive++;
      end
      env.wait_idle();
      foreach (model.lines[la]) if (model.lines[la].latest != model.memory_value(la)) dirty++;
      writes = memory_writes();
      flush_watch = 1;
      flush_started = 0;
      flush_checked = 0;
      run_flush("idle flush");
      env.wait_idle();
      writes = memory_writes() - writes;
      if (!flush_checked) fail("irq did not rise at the end of the flush");
      if (writes < dirty || writes > dirty + exclusive)
        fail($sformatf("%0d memory writes for %0d dirty lines and %0d exclusive ones", writes, dirty, exclusive));
      foreach (env.agents[c]) if (env.agents[c].state.num() != 0) fail($sformatf("core %0d still holds lines", c));
      for (int b = 0; b < geom.banks; b++)
        for (int s = 0; s < geom.sets; s++)
          if (ecc.valid_lines(b, s) != 0) fail($sformatf("bank %0d set %0d holds %0d lines after the flush", b, s,
                                                         ecc.valid_lines(b, s)));
      foreach (model.lines[la])
        if (model.lines[la].latest != model.memory_value(la)) fail($sformatf("line %h not in memory after the flush", la));
      $display("idle flush: %0d dirty lines, %0d memory writes", dirty, writes);
      flush_watch = 0;
      env.finish();
    endtask

    // FLUSH WATCH
    bit flush_strict;
    int flush_margin = 400;  // cycles before the start a request still counts as in flight
    int flush_untouched;

    function void watch_flush();
      virtual cl2_apb_if apb = env.apb.vif;
      bit written;
      if (env.in_reset) begin
        last_irq = 0;
        end_armed = 0;
        end_snapshot_due = 0;
        return;
      end
      watch_ports();
      written = apb.psel && apb.penable && apb.pready && apb.pwrite && !apb.pslverr;
      if (end_armed) follow_end();
      if (flush_watch && !flush_started && written && apb.paddr == REG_FLUSH_CTRL && apb.pwdata[0]) begin
        flush_started = 1;
        flush_start_cycle = env.cycle;
        touch_open();
        arm_end(1, MNT_CLEAN_INV_WAY);
      end
      if (end_watch && !end_armed && written && apb.paddr == REG_MNT_CMD && apb.pwdata[2:0] <= MNT_CLEAN_INV_WAY)
        arm_end(0, apb.pwdata[2:0]);
      if (env.sys.irq && !last_irq) begin
        irq_rise = env.cycle;
        if (end_armed) check_end(env.cycle - 1);
        if (flush_watch && flush_started && !flush_checked) check_flush_guarantee();
      end
      last_irq = env.sys.irq;
    endfunction

    // Only a line fetched again since the flush started may still be cached
    function void check_flush_guarantee();
      flush_checked = 1;
      flush_lines_checked = end_lines_taken + end_lines_later + end_lines_bytes;
      if (!flush_strict) return;
      foreach (model.lines[la]) begin
        if (touched.exists(la) && touched[la] >= flush_start_cycle - flush_margin) continue;
        flush_untouched++;
        if (ecc.way_of(la) != -1)
          model.error($sformatf("flush done: line %h, untouched since before the flush, is in way %0d", la,
                                ecc.way_of(la)));
        foreach (env.agents[c])
          if (env.agents[c].state.exists(la))
            model.error($sformatf("flush done: core %0d holds %h, untouched since before the flush", c, la));
      end
    endfunction

    // END POINT WATCH
    // An operation is followed from the cycle its command write completes to
    // the rising irq, so only the done bits may be enabled while it runs.
    // The end is the cycle before that rise. Memory as of the B responses
    // before the end must hold each covered line as it was one cycle after
    // the take, or as it was at some later cycle. The snapshot waits that
    // cycle because a store in the take cycle counts as earlier.
    //
    // A write the bank hands over after it has finished its part need not
    // be answered by the end, and the port does not show that point. Only
    // the writes already offered at the take are therefore required to have
    // their B, and the data check covers the operation's own writes.
    bit end_watch;
    bit end_armed;
    bit end_snapshot_due;
    bit end_is_flush;
    bit [2:0] end_op;
    longint end_taken;
    longint end_cycle = -1;
    line_t cmd_line;  // line or row of the last command sent
    int cmd_way;
    bit end_row_valid;
    line_t end_row_line;  // line in the named row at the snapshot
    int end_row_state;  // 0 kept, 1 emptied first, 2 taken by another line first
    line_data_t end_versions[line_t][$];
    bit end_io_written[line_t];
    bit end_amo_open[line_t];
    bit end_victims[line_t];  // victims of the set at the snapshot
    longint end_victim_asked[line_t];  // first request of a victim after the take and before its AW
    bit end_victim_refetched[line_t];  // read from memory since that request
    bit end_victim_written[line_t];  // AW since the take
    int end_install_margin = 64;  // cycles after a request or fill closes during which its install can still be due
    int end_ops;
    int end_lines_taken;  // lines holding their data at the take
    int end_lines_later;  // lines holding later data
    int end_lines_bytes;  // lines matched byte by byte against I/O writes
    int end_lines_io;  // checked lines that an I/O write reached during the operation
    int end_lines_skipped;
    int end_rows_checked;  // by-way rows whose line was checked
    int end_victims_checked;  // victims of the set checked against memory
    int end_victims_missed;  // lines out of the tags with a miss in flight at the take
    int end_victims_handed;  // victims handed to a request after the take
    int end_victims_door;  // candidates a live victim entry held at the snapshot, for the report only
    int end_writes_lost;  // covered writes answered SLVERR or DECERR
    int end_late_found;
    bit end_bus_error;  // a covered write got an error B well inside the window, BUS_ERR required
    bit end_bus_edge;  // one got it within a cycle of the window's edges, BUS_ERR allowed

    function string end_name();
      if (end_is_flush) return $sformatf("flush taken at %0d", end_taken);
      return $sformatf("%s of %h taken at %0d", mnt_name(end_op), cmd_line, end_taken);
    endfunction

    function bit end_covers(line_t la);
      if (end_is_flush) return 1;
      if (end_op[1]) return geom.bank_of(la) == geom.bank_of(cmd_line) && geom.set_of(la) == geom.set_of(cmd_line);
      return la == cmd_line;
    endfunction

    function void row_line(line_t in_set, int way, output bit valid, output line_t la);
      bit [ECC_TAG_ROW_W-1:0] row = ecc.door.tag_row(geom.bank_of(in_set), geom.set_of(in_set));
      bit [63:0] entry = 64'(row >> (way * (ecc.tag_w + 1)));
      valid = entry[ecc.tag_w];
      la = geom.line_of(geom.bank_of(in_set), geom.set_of(in_set), longint'(entry) & ((longint'(1) << ecc.tag_w) - 1));
    endfunction

    function void arm_end(bit flush, bit [2:0] op);
      end_armed = 1;
      end_snapshot_due = 1;
      end_is_flush = flush;
      end_op = op;
      end_taken = env.cycle;
      end_versions.delete();
      end_io_written.delete();
      end_amo_open.delete();
      end_victims.delete();
      end_victim_asked.delete();
      end_victim_refetched.delete();
      end_victim_written.delete();
      end_row_valid = 0;
      end_row_state = 0;
    endfunction

    function void end_cover(line_t la);
      if (model.amo_lines.exists(la) || model.ecc_bad.exists(la)) begin
        end_lines_skipped++;
        return;
      end
      end_versions[la].push_back(model.latest(la));
    endfunction

    // Lines written since the take, each cycle
    function void follow_end();
      if (end_snapshot_due) begin
        end_snapshot_due = 0;
        if (end_is_flush) begin
          foreach (model.lines[la]) if (model.lines[la].latest != env.memory_at_b.value(la)) end_cover(la);
        end else if (!end_op[1]) end_cover(cmd_line);
        else begin
          row_line(cmd_line, cmd_way, end_row_valid, end_row_line);
          if (end_row_valid) end_cover(end_row_line);

          // Victims of the set chosen before the take
          foreach (model.lines[la])
            if (end_covers(la) && !end_versions.exists(la) && ecc.way_of(la) == -1 &&
                model.lines[la].latest != env.memory_at_b.value(la)) begin
              if (victim_ram != null && victim_ram.writes(geom.bank_of(la), longint'(la))) end_victims_door++;
              if (miss_in_flight(la)) begin
                end_victims_missed++;
                continue;
              end
              end_cover(la);
              end_victims[la] = 1;
            end
        end
      end
      follow_victims();

      foreach (end_versions[la]) begin
        if (model.amo_lines.exists(la))
          foreach (model.amo_lines[la].open[i])
            if (model.amo_lines[la].open[i].io) end_io_written[la] = 1;
            else end_amo_open[la] = 1;
        if (model.latest(la) != end_versions[la][$]) end_versions[la].push_back(model.latest(la));
      end
      if (!end_is_flush && end_op[1] && end_row_valid && end_row_state == 0) begin
        bit valid;
        line_t now;
        row_line(cmd_line, cmd_way, valid, now);
        if (!valid) end_row_state = 1;
        else if (now != end_row_line) end_row_state = 2;
      end
    endfunction

    // A line of the set can be out of the tags without being a victim,
    // because a miss writes its tag only at the install while the requester
    // may already hold and store to the data, and a miss behind an eviction
    // takes the victim's data without a write. The ports do not show the
    // install, so a request, I/O burst or fill of the line that closed less
    // than end_install_margin cycles before the take still counts as open.
    function bit miss_in_flight(line_t la);
      return line_open.exists(la) && line_open[la] >= end_taken - end_install_margin;
    endfunction

    // A request after the take can take a victim's data before its write
    // starts, and then no write follows. Only a request with no AW of the
    // line ahead of it and no AR of the line behind it releases the victim
    // from the memory check, and the model checks the data it is granted.
    function void follow_victims();
      foreach (end_victims[la]) begin
        if (last_aw.exists(la) && last_aw[la] > end_taken) end_victim_written[la] = 1;
        if (!end_victim_written.exists(la) && !end_victim_asked.exists(la) && touched.exists(la) &&
            touched[la] > end_taken)
          end_victim_asked[la] = touched[la];
        if (end_victim_asked.exists(la) && last_ar.exists(la) && last_ar[la] >= end_victim_asked[la])
          end_victim_refetched[la] = 1;
      end
    endfunction

    // What the victim entries hold for a line, for messages only
    function string victim_note(line_t la);
      int bank = geom.bank_of(la);
      if (victim_ram == null) return "";
      if (victim_ram.writes(bank, longint'(la))) return ", a live victim entry holds it";
      if (victim_ram.claimed(bank, longint'(la))) return ", a victim entry handed to a miss holds it";
      return ", no victim entry holds it";
    endfunction

    // Every byte is a byte of some version of the line or one an I/O write
    // since the take strobed into it
    function bit io_bytes_match(line_t la, line_data_t held);
      bit [63:0] matched = 0;
      cl2_io_xfer writes[$];
      foreach (end_versions[la][v])
        for (int b = 0; b < 64; b++) if (held[8*b+:8] == end_versions[la][v][8*b+:8]) matched[b] = 1;
      foreach (io.finished[i]) if (io.finished[i].write && io.finished[i].finished >= end_taken) writes.push_back(io.finished[i]);
      foreach (io.writes_open[i]) writes.push_back(io.writes_open[i]);
      foreach (io.w_order[i]) writes.push_back(io.w_order[i]);
      foreach (writes[i])
        for (int n = 0; n < writes[i].count() && n < writes[i].strb.size(); n++) begin
          bit [43:0] at = writes[i].beat_addr(n);
          bit [31:0] lanes = writes[i].lanes(n) & writes[i].strb[n];
          if (line_t'(at >> 6) != la) continue;
          for (int lane = 0; lane < 32; lane++)
            if (lanes[lane] && held[(int'(at[5]) * 32 + lane)*8+:8] == writes[i].data[n][lane*8+:8])
              matched[int'(at[5]) * 32 + lane] = 1;
        end
      return matched == '1;
    endfunction

    function bit write_lost(line_t la);
      if (env.memory_at_b.lost.exists(la)) return 1;
      foreach (env.memory_at_b.answered[i])
        if (env.memory_at_b.answered[i].line == la && env.memory_at_b.answered[i].resp[1] &&
            env.memory_at_b.answered[i].b_cycle >= end_taken)
          return 1;
      return 0;
    endfunction

    function void check_end(longint end_at);
      cl2_seen_write late[$];
      string what = end_name();
      end_armed = 0;
      end_cycle = end_at;
      end_ops++;

      // Writes offered by the take
      env.memory_at_b.late(end_at, late);
      foreach (late[i])
        if (late[i].offered <= end_taken && end_covers(late[i].line)) begin
          end_late_found++;
          model.error($sformatf("%s ended at %0d, the write of %h offered at %0d %s", what, end_at, late[i].line,
                                late[i].offered, late[i].b_cycle < 0 ? "has no B yet" :
                                $sformatf("got its B at %0d", late[i].b_cycle)));
        end

      // An error B between the command and the fourth cycle before the end
      // sets BUS_ERR. A cycle of slack is left at either edge.
      end_bus_error = 0;
      end_bus_edge = 0;
      foreach (env.memory_at_b.answered[i]) begin
        cl2_seen_write write = env.memory_at_b.answered[i];
        if (!write.resp[1] || !end_covers(write.line)) continue;
        if (write.b_cycle > end_taken && write.b_cycle < end_at - 4) end_bus_error = 1;
        else if (write.b_cycle >= end_taken - 1 && write.b_cycle <= end_at - 3) end_bus_edge = 1;
      end

      // The named row
      if (!end_is_flush && end_op[1] && end_row_valid) begin
        bit reached = end_op[0] ? end_row_state == 1 : end_row_state == 0;
        bit valid;
        line_t now;
        row_line(cmd_line, cmd_way, valid, now);
        if (end_op[0] && end_row_state == 0)
          model.error($sformatf("%s ended at %0d with %h still in way %0d", what, end_at, end_row_line, cmd_way));
        if (!reached) begin
          end_versions.delete(end_row_line);
          end_lines_skipped++;
        end else end_rows_checked++;
      end

      // Memory as of B
      foreach (end_versions[la]) begin
        line_data_t held = env.memory_at_b.value(la, end_at);
        bit later = 0;
        if (end_amo_open.exists(la)) begin
          end_lines_skipped++;
          continue;
        end
        if (end_victims.exists(la) && end_victim_asked.exists(la) && !end_victim_refetched.exists(la)) begin
          end_victims_handed++;
          continue;
        end
        if (write_lost(la)) begin
          end_writes_lost++;
          continue;
        end
        if (end_victims.exists(la)) end_victims_checked++;
        foreach (end_versions[la][v]) if (v > 0 && held == end_versions[la][v]) later = 1;
        if (end_io_written.exists(la)) end_lines_io++;
        if (held == end_versions[la][0]) end_lines_taken++;
        else if (later) end_lines_later++;
        else if (end_io_written.exists(la) && io_bytes_match(la, held)) end_lines_bytes++;
        else
          model.error($sformatf("%s ended at %0d: memory as of B holds %h for line %h, neither its data at the take (%h) nor later data%s",
                                what, end_at, held, la, end_versions[la][0],
                                end_victims.exists(la) ? {" (a victim of the set", victim_note(la), ")"} : ""));
      end
    endfunction

    function void end_report(string what);
      $display("%s: %0d ends checked, lines holding their data at the take %0d, later data %0d, I/O bytes %0d, written by I/O %0d, skipped %0d, by-way rows %0d, lost writes %0d",
               what, end_ops, end_lines_taken, end_lines_later, end_lines_bytes, end_lines_io, end_lines_skipped,
               end_rows_checked, end_writes_lost);
      $display("%s: victims of the set checked %0d, left out with a miss in flight %0d, handed to a later request %0d, held by a live victim entry %0d",
               what, end_victims_checked, end_victims_missed, end_victims_handed, end_victims_door);
    endfunction

    // PORT WATCH
    // The testbench's own view of the ports, taken every cycle. Counters,
    // maintenance ordering and prefetch checks are compared with it.

    int seen_req[CL2_NCORE];
    int seen_ar[2];
    int seen_aw[2];
    int seen_aw_bank[4];
    int seen_snoops[4];
    int seen_snoop_data[4];  // snoop responses with data, by bank of the line
    bit requested[line_t];  // lines some core has requested
    longint touched[line_t];  // last core request or I/O burst on a line
    longint first_ar[line_t];
    longint last_ar[line_t];
    longint last_aw[line_t];
    longint line_open[line_t];  // last cycle with a core request, I/O burst or fill of the line open, under the end watch
    int ar_count[line_t];
    longint error_beat[2];  // last R beat with an error, by port
    line_t ar_line[2][int];  // open fills by port and ARID
    int fills_open[4];
    longint fills_busy_since[4];  // fills_open at or above pf_watch_threshold since this cycle
    int pf_watch_threshold = -1;
    int pf_window = 16;
    line_t pf_lines[$];  // ARs of lines that no core had requested
    longint pf_cycles[$];
    int pf_under_load;  // such ARs with the bank's fills at the threshold for pf_window cycles

    function void watch_ports();
      foreach (env.agents[c]) watch_core(c);
      if (env.io.vif.arvalid && env.io.vif.arready)
        touch_burst(env.io.vif.araddr, env.io.vif.arlen, env.io.vif.arsize, env.io.vif.arburst);
      if (env.io.vif.awvalid && env.io.vif.awready)
        touch_burst(env.io.vif.awaddr, env.io.vif.awlen, env.io.vif.awsize, env.io.vif.awburst);
      foreach (env.mems[p]) watch_memory(p);
      if (end_watch) mark_open_lines();
      for (int b = 0; b < geom.banks; b++)
        if (pf_watch_threshold < 0 || fills_open[b] < pf_watch_threshold) fills_busy_since[b] = -1;
        else if (fills_busy_since[b] < 0) fills_busy_since[b] = env.cycle;
    endfunction

    function void watch_core(int core);
      virtual cl2_core_if vif = env.agents[core].vif;
      line_t la;
      if (vif.req_valid) begin
        la = line_t'(vif.req_addr >> 6);
        seen_req[core] += 1;
        requested[la] = 1;
        touched[la] = env.cycle;
      end
      if (vif.snp_valid) begin
        la = line_t'(vif.snp_addr);
        seen_snoops[geom.bank_of(la)] += 1;
      end
      if (vif.srsp_valid && vif.srsp_last && vif.srsp_opcode inside {CL2_SRSP_INV_DATA, CL2_SRSP_SHARED_DATA}) begin
        la = line_t'(vif.srsp_addr);
        seen_snoop_data[geom.bank_of(la)] += 1;
      end
    endfunction

    function void watch_memory(int port);
      virtual cl2_axi_if vif = env.mems[port].vif;
      line_t la;
      int bank;
      if (vif.awvalid && vif.awready) begin
        la = line_t'(vif.awaddr >> 6);
        last_aw[la] = env.cycle;
        seen_aw[port] += 1;
        seen_aw_bank[geom.bank_of(la)] += 1;
      end
      if (vif.arvalid && vif.arready) begin
        la = line_t'(vif.araddr >> 6);
        bank = geom.bank_of(la);
        seen_ar[port] += 1;
        if (!first_ar.exists(la)) first_ar[la] = env.cycle;
        last_ar[la] = env.cycle;
        ar_count[la] = ar_count.exists(la) ? ar_count[la] + 1 : 1;
        if (!requested.exists(la)) begin
          pf_lines.push_back(la);
          pf_cycles.push_back(env.cycle);
          if (pf_watch_threshold >= 0 && fills_busy_since[bank] >= 0 && env.cycle - fills_busy_since[bank] >= pf_window)
            pf_under_load += 1;
        end
        ar_line[port][int'(vif.arid)] = la;
        fills_open[bank] += 1;
      end
      if (vif.rvalid && vif.rready && vif.rresp[1]) error_beat[port] = env.cycle;
      if (vif.rvalid && vif.rready && vif.rlast && ar_line[port].exists(int'(vif.rid))) begin
        la = ar_line[port][int'(vif.rid)];
        fills_open[geom.bank_of(la)] -= 1;
        ar_line[port].delete(int'(vif.rid));
      end
    endfunction

    // Every line an I/O burst may reach, taken wide for WRAP and FIXED
    function void burst_lines(bit [43:0] addr, bit [7:0] len, bit [2:0] size, bit [1:0] burst, output line_t first,
                              output line_t last);
      longint bytes = (longint'(len) + 1) << size;
      bit [43:0] low = addr;
      if (burst == AXI_WRAP) low = addr & ~44'(bytes - 1);
      first = line_t'(low >> 6);
      last = line_t'((low + 44'(bytes) - 1) >> 6);
    endfunction

    function void touch_burst(bit [43:0] addr, bit [7:0] len, bit [2:0] size, bit [1:0] burst);
      line_t first, last;
      burst_lines(addr, len, size, burst, first, last);
      for (line_t la = first; la <= last; la++) touched[la] = env.cycle;
    endfunction

    function void mark_burst(cl2_io_xfer xfer);
      line_t first, last;
      burst_lines(xfer.addr, xfer.len, xfer.size, xfer.burst, first, last);
      for (line_t la = first; la <= last; la++) line_open[la] = env.cycle;
    endfunction

    // Lines with a core request, I/O burst or fill open this cycle
    function void mark_open_lines();
      foreach (model.outstanding[c]) foreach (model.outstanding[c][t]) line_open[model.outstanding[c][t].line] = env.cycle;
      foreach (ar_line[p]) foreach (ar_line[p][id]) line_open[ar_line[p][id]] = env.cycle;
      foreach (io.reads_open[i]) mark_burst(io.reads_open[i]);
      foreach (io.writes_open[i]) mark_burst(io.writes_open[i]);
      foreach (io.w_order[i]) mark_burst(io.w_order[i]);
    endfunction

    // Lines with a request or burst open now count as touched
    function void touch_open();
      foreach (env.agents[c]) foreach (env.agents[c].busy[la]) touched[la] = env.cycle;
      foreach (io.reads_open[i]) touch_burst(io.reads_open[i].addr, io.reads_open[i].len, io.reads_open[i].size,
                                             io.reads_open[i].burst);
      foreach (io.writes_open[i]) touch_burst(io.writes_open[i].addr, io.writes_open[i].len, io.writes_open[i].size,
                                              io.writes_open[i].burst);
    endfunction

    // REGISTER HELPERS
    task automatic read_count(bit [11:0] at, output longint value);
      bit [31:0] low, high;
      env.apb.read(at, low);
      env.apb.read(at + 12'h4, high);
      value = {high[15:0], low};
    endtask

    task automatic expect_reg(bit [11:0] at, bit [31:0] expected, string what);
      bit [31:0] value;
      env.apb.read(at, value);
      if (value != expected) fail($sformatf("%s: register %h reads %h, expected %h", what, at, value, expected));
    endtask

    function bit [11:0] perf_bank(int bank, int event_index);
      return REG_PERF_BANK + 12'(8'h80 * bank + 8 * event_index);
    endfunction

    // Offsets of every performance counter, with the bank it belongs to
    // (-1 for the core and port counters)
    function void perf_offsets(output bit [11:0] offsets[$], output int banks[$]);
      offsets.delete();
      banks.delete();
      for (int c = 0; c < CL2_NCORE; c++) begin
        offsets.push_back(REG_PERF_CORE_REQ + 12'(8 * c));
        banks.push_back(-1);
      end
      for (int p = 0; p < 2; p++) begin
        offsets.push_back(REG_PERF_AXI_RD + 12'(16 * p));
        offsets.push_back(REG_PERF_AXI_WR + 12'(16 * p));
        banks.push_back(-1);
        banks.push_back(-1);
      end
      for (int b = 0; b < 4; b++)
        for (int e = 0; e < PEV_COUNT; e++) begin
          offsets.push_back(perf_bank(b, e));
          banks.push_back(b);
        end
    endfunction

    // COUNTEREXAMPLE 4
    // A full-line I/O write leaves A dirty with no holder, a ReadShared of B
    // takes the way of A, and a clean by address of A arrives while A waits
    // in its victim entry for memory to take the write. The clean must not
    // end before the last W beat of A.
    task test_mnt_cex_4();
      line_t a, b;
      line_data_t written;
      int way, port, guard;
      bit [31:0] value;
      bit [1:0] status;
      cl2_io_xfer write;
      if (!env.build.has_io) fail("counterexample 4 needs the I/O-coherent port");
      set_latency(4, 30);
      env.knobs.drop_on_shared_pct = 0;
      io_setup();
      io_gen.partial_pct = 0;
      io_gen.stray_strobe_pct = 0;
      bring_up();
      env.apb.write(REG_INT_ENABLE, INT_MNT_DONE);
      for (int round = 0; round < 4; round++) begin
        a = fresh_line(round % geom.banks, (round + 1) % geom.sets);
        b = fresh_line(round % geom.banks, (round + 1) % geom.sets);
        port = geom.port_of(a);

        // A dirty with no holder
        write = io_burst(1, {a, 6'b0}, 2, 5, AXI_INCR, 6'(32 + round));
        io_run(write);
        if (write.resp[0] != AXI_OKAY) fail($sformatf("round %0d: full-line I/O write of %h answered %0d", round, a,
                                                      write.resp[0]));
        written = {write.data[1], write.data[0]};
        env.wait_idle();
        way = find_way(a);

        // B takes the way of A, memory holds back the write of A
        env.mems[port].aw_ready_pct = 0;
        set_latency(300, 300);
        env.apb.write(REG_PART_MASK_CORE, 32'(1) << way);
        load(0, b);
        guard = 0;
        while (!env.mems[port].vif.awvalid && guard++ < 400) env.wait_cycles(1);
        if (guard >= 400) fail($sformatf("round %0d: the write of the victim %h never started", round, a));

        // Clean by address of A while A is in the victim entry
        irq_rise = -1;
        mnt_command(MNT_CLEAN_ADDR, a);
        env.apb.read(REG_MNT_STATUS, value);
        if (!value[0]) fail($sformatf("round %0d: MNT_STATUS %h right after the clean of %h", round, value, a));
        env.wait_cycles(60);
        env.apb.read(REG_MNT_STATUS, value);
        if (!value[0] || irq_rise >= 0)
          fail($sformatf("round %0d: clean of %h ended (MNT_STATUS %h) while its victim write waits for AWREADY", round,
                         a, value));
        env.mems[port].aw_ready_pct = 100;
        mnt_wait(status, $sformatf("round %0d clean of %h", round, a));
        if (status != CL2_STATUS_OKAY) fail($sformatf("round %0d: OP_STATUS %0d", round, status));
        env.wait_idle();
        if (env.memory_at_b.last_b(a) < 0) fail($sformatf("round %0d: no memory write of %h", round, a));
        if (irq_rise - 1 <= env.memory_at_b.last_b(a))
          fail($sformatf("round %0d: clean of %h ended at %0d, B of its write at %0d", round, a, irq_rise - 1,
                         env.memory_at_b.last_b(a)));
        if (env.memory_at_b.value(a, irq_rise - 1) != written)
          fail($sformatf("round %0d: memory as of B does not hold the I/O data of %h at the end", round, a));
        if (model.memory_value(a) != written)
          fail($sformatf("round %0d: memory does not hold the I/O data of %h", round, a));
        if (last(0, b).rsp_opcode != CL2_RSP_DATA_UNIQUE || last(0, b).rsp_status != CL2_STATUS_OKAY)
          fail($sformatf("round %0d: ReadShared of %h answered %0d status %0d", round, b, last(0, b).rsp_opcode,
                         last(0, b).rsp_status));
        env.apb.write(REG_PART_MASK_CORE, 0);
        set_latency(4, 30);
        evict_all();
      end
      env.finish();
    endtask

    // RANDOM OPERATIONS UNDER TRAFFIC
    // Every kind of operation on pool lines and on random rows, one at a
    // time, now and then a flush, while every core runs random traffic. A
    // clean tells the model which lines it may write.
    task test_mnt_random();
      line_t pool[$];
      int ops = arg("ops", 600);
      int operations = 0;
      bit traffic_done = 0;
      set_latency(2, 60);
      env.knobs.evict_permille = 4;
      env.knobs.credit_delay = 2;
      env.knobs.ack_delay = 3;
      env.knobs.snoop_delay = 2;
      env.knobs.drop_on_shared_pct = 20;
      bring_up();
      env.make_pool(pool, arg("pool", 48), geom.sets < 4 ? geom.sets : 4, geom.banks);
      fork
        begin
          env.random_traffic(pool, ops, 35, 8, env.build.has_atomics ? arg("amo_pct", 0) : 0);
          traffic_done = 1;
        end
        while (!traffic_done) begin
          bit [2:0] op = 3'($urandom_range(3));
          line_t la = pool[$urandom_range(pool.size() - 1)];
          int way = $urandom_range(15);
          line_t reached[$];
          bit [1:0] status;
          string what;
          env.wait_cycles($urandom_range(40));
          if ($urandom_range(99) < 3) begin
            run_flush($sformatf("flush after %0d operations", operations));
            continue;
          end
          if (op[1]) begin
            foreach (pool[i])
              if (geom.bank_of(pool[i]) == geom.bank_of(la) && geom.set_of(pool[i]) == geom.set_of(la))
                reached.push_back(pool[i]);
          end else reached.push_back(la);
          what = $sformatf("operation %0d, %s of %h way %0d", operations, mnt_name(op), la, way);
          if (!op[0]) foreach (reached[i]) model.clean_begin(reached[i]);
          mnt_command(op, la, way);
          mnt_wait(status, what);
          if (!op[0]) foreach (reached[i]) model.clean_end(reached[i]);
          if (status != CL2_STATUS_OKAY) fail($sformatf("%s: OP_STATUS %0d", what, status));
          operations++;
        end
      join
      $display("%0d maintenance operations under traffic", operations);
      if (operations < 20) fail("too few maintenance operations in the run");
      env.finish();
    endtask

    // MAINTENANCE REGISTERS
    // Reset values, field masks and the SET and BANK bits the geometry
    // leaves out
    task test_mnt_regs();
      bit [31:0] set_mask = 32'((geom.sets - 1) << 4);
      bit [31:0] bank_mask = 32'((geom.banks - 1) << 24);
      bit [31:0] value;
      env.start();
      env.apb.read(REG_MNT_STATUS, value);
      if (value != 32'h1) fail($sformatf("MNT_STATUS %h before INIT_DONE", value));
      env.wait_credits();
      expect_reg(REG_MNT_STATUS, 0, "MNT_STATUS after INIT_DONE");
      expect_reg(REG_MNT_ADDR_LO, 0, "MNT_ADDR_LO reset");
      expect_reg(REG_MNT_ADDR_HI, 0, "MNT_ADDR_HI reset");
      expect_reg(REG_MNT_ROW, 0, "MNT_ROW reset");
      expect_reg(REG_FLUSH_PROGRESS, 0, "FLUSH_PROGRESS reset");
      env.apb.write(REG_MNT_ADDR_LO, 32'hFFFF_FFFF);
      expect_reg(REG_MNT_ADDR_LO, 32'hFFFF_FFC0, "MNT_ADDR_LO all ones");
      env.apb.write(REG_MNT_ADDR_HI, 32'hFFFF_FFFF);
      expect_reg(REG_MNT_ADDR_HI, 32'h0000_0FFF, "MNT_ADDR_HI all ones");
      env.apb.write(REG_MNT_ADDR_LO, 32'h1234_5678, 0, 4'b0010);
      expect_reg(REG_MNT_ADDR_LO, 32'hFFFF_56C0, "MNT_ADDR_LO written in byte lane 1");
      env.apb.write(REG_MNT_ROW, 32'hFFFF_FFFF);
      expect_reg(REG_MNT_ROW, 32'hF | set_mask | bank_mask, "MNT_ROW all ones");
      env.apb.write(REG_MNT_ROW, 32'h0255_5555);
      expect_reg(REG_MNT_ROW, 32'h0255_5555 & (32'hF | set_mask | bank_mask), "MNT_ROW pattern");
      env.apb.write(REG_MNT_ROW, 0);
      env.apb.write(REG_MNT_ADDR_LO, 0);
      env.apb.write(REG_MNT_ADDR_HI, 0);
      expect_reg(REG_MNT_CMD, 0, "MNT_CMD read");
      expect_reg(REG_FLUSH_CTRL, 0, "FLUSH_CTRL read");
      env.finish(0);
    endtask

    // PERFORMANCE COUNTER REGISTERS
    // Reset values, widths, byte lanes, CLEAR and FREEZE, and the registers
    // of units or banks left out of the build reading zero
    task test_perf_regs();
      bit [11:0] offsets[$];
      int banks[$];
      bit [31:0] value;
      bit counters = env.build.has_counters;
      bit prefetch = env.build.has_prefetch;
      env.start();
      env.wait_credits();

      // Prefetch control
      for (int i = 0; i < CL2_NCORE; i++) begin
        bit [11:0] at = REG_PF_CTRL + 12'(4 * i);
        expect_reg(at, prefetch ? 32'h110 : 0, "PF_CTRL reset");
        env.apb.write(at, 32'h0);
        expect_reg(at, prefetch ? 32'h110 : 0, "PF_CTRL with DEGREE and DISTANCE written 0");
        env.apb.write(at, 32'hFFFF_FFFF);
        expect_reg(at, prefetch ? 32'hF71 : 0, "PF_CTRL all ones");
        env.apb.write(at, 32'h0000_0A50 | 32'(i & 1));
        expect_reg(at, prefetch ? (32'h0000_0A50 | 32'(i & 1)) : 0, "PF_CTRL");
        env.apb.write(at, 32'h110);
      end
      expect_reg(REG_PF_THRESHOLD, prefetch ? 24 : 0, "PF_THRESHOLD reset");
      env.apb.write(REG_PF_THRESHOLD, 40);
      expect_reg(REG_PF_THRESHOLD, prefetch ? 32 : 0, "PF_THRESHOLD written 40");
      env.apb.write(REG_PF_THRESHOLD, 32'hFFFF_FFC5);
      expect_reg(REG_PF_THRESHOLD, prefetch ? 5 : 0, "PF_THRESHOLD written FFFFFFC5");
      env.apb.write(REG_PF_THRESHOLD, 0);
      expect_reg(REG_PF_THRESHOLD, 0, "PF_THRESHOLD written 0");
      env.apb.write(REG_PF_THRESHOLD, 32);
      expect_reg(REG_PF_THRESHOLD, prefetch ? 32 : 0, "PF_THRESHOLD written 32");
      env.apb.write(REG_PF_THRESHOLD, 24);

      // Counters frozen, so that nothing counts while they are written
      expect_reg(REG_PERF_CTRL, 0, "PERF_CTRL reset");
      env.apb.write(REG_PERF_CTRL, 32'hFFFF_FFFD);
      expect_reg(REG_PERF_CTRL, counters ? 1 : 0, "PERF_CTRL with FREEZE written");
      perf_offsets(offsets, banks);
      foreach (offsets[i]) begin
        bit present = counters && banks[i] < geom.banks;
        bit [31:0] low = 32'h9E37_79B9 ^ 32'(i * 32'h0101_0101);
        bit [31:0] high = 32'hC0DE_5A00 | 32'(i);
        expect_reg(offsets[i], 0, "counter reset");
        expect_reg(offsets[i] + 4, 0, "counter reset, high half");
        env.apb.write(offsets[i] + 4, high);
        env.apb.write(offsets[i], low);
        expect_reg(offsets[i], present ? low : 0, "counter written");
        expect_reg(offsets[i] + 4, present ? {16'h0, high[15:0]} : 0, "counter high half written");
        env.apb.write(offsets[i], 32'hA5A5_A5A5, 0, 4'b0100);
        expect_reg(offsets[i], present ? {low[31:24], 8'hA5, low[15:0]} : 0, "counter written in byte lane 2");
      end

      // Offsets between the counters are not mapped
      if (counters) begin
        bit [11:0] holes[$] = '{12'h404, 12'h47C, 12'h4E0, 12'h5FC, 12'h668, 12'h6FC, 12'h7FC};
        foreach (holes[i]) begin
          env.apb.read(holes[i], value, 1);
          env.apb.write(holes[i], 32'h1, 1);
        end
      end

      // CLEAR zeroes every count at once, and leaves the error counts
      env.apb.write(REG_CNT_ECC_CORR, 32'h0000_0007);
      env.apb.write(REG_PERF_CTRL, 32'h3);
      expect_reg(REG_PERF_CTRL, counters ? 1 : 0, "PERF_CTRL after CLEAR");
      foreach (offsets[i]) begin
        expect_reg(offsets[i], 0, "counter after CLEAR");
        expect_reg(offsets[i] + 4, 0, "counter high half after CLEAR");
      end
      expect_reg(REG_CNT_ECC_CORR, 7, "CNT_ECC_CORR after a performance counter CLEAR");
      env.apb.write(REG_CNT_ECC_CORR, 0);
      env.apb.write(REG_PERF_CTRL, 0);
      expect_reg(REG_PERF_CTRL, 0, "PERF_CTRL after FREEZE cleared");
      env.finish(0);
    endtask

    // PERFORMANCE COUNTS
    // A directed run whose events are known from the script, compared with
    // the counters, then the 48-bit read, FREEZE and CLEAR
    task test_perf_counts();
      int hits[4], misses[4], evictions[4], dirty[4], forwards[4], snoops[4], corrected[4], uncorrectable[4];
      line_t lines[8];
      longint count;
      longint earlier[$];
      bit [11:0] watched[$];
      bit [31:0] value;
      bit [1:0] status;
      string wrong = "";
      if (!env.build.has_counters) fail("the build has no performance counters");
      set_latency(4, 30);
      env.knobs.drop_on_shared_pct = 0;
      bring_up();
      env.apb.write(REG_PERF_CTRL, 32'h2);
      foreach (seen_req[c]) seen_req[c] = 0;
      seen_ar = '{0, 0};
      seen_aw = '{0, 0};
      foreach (seen_snoops[b]) begin
        seen_snoops[b] = 0;
        seen_snoop_data[b] = 0;
      end
      foreach (lines[i]) lines[i] = fresh_line(i % geom.banks, i % geom.sets);

      // Misses
      foreach (lines[i]) begin
        load(i, lines[i]);
        env.wait_idle();
        misses[geom.bank_of(lines[i])] += 1;
      end

      // Hits that snoop the E owner, which may forward its clean data
      foreach (lines[i]) begin
        int bank = geom.bank_of(lines[i]);
        int data_before = seen_snoop_data[bank];
        load((i + 1) % CL2_NCORE, lines[i]);
        env.wait_idle();
        hits[bank] += 1;
        snoops[bank] += 1;
        forwards[bank] += seen_snoop_data[bank] - data_before;
      end

      // Upgrades of a sharer, which invalidate the other sharer
      foreach (lines[i]) begin
        store(i, lines[i], 1);
        env.wait_idle();
        hits[geom.bank_of(lines[i])] += 1;
        snoops[geom.bank_of(lines[i])] += 1;
      end

      // Hits that snoop the M owner, which always forwards
      foreach (lines[i]) begin
        load((i + 2) % CL2_NCORE, lines[i]);
        env.wait_idle();
        hits[geom.bank_of(lines[i])] += 1;
        snoops[geom.bank_of(lines[i])] += 1;
        forwards[geom.bank_of(lines[i])] += 1;
      end
      evict_all();

      // Evictions of dirty lines with no L1 copy
      for (int i = 0; i < 4; i++) begin
        int writes;
        int bank = geom.bank_of(lines[i]);
        evict_from_l2(lines[i], writes);
        misses[bank] += 1;
        evictions[bank] += 1;
        dirty[bank] += 1;
        if (writes != 1) fail($sformatf("eviction of the dirty line %h wrote memory %0d times", lines[i], writes));
      end

      // Maintenance write
      mnt_command(MNT_CLEAN_ADDR, lines[4]);
      mnt_wait(status, "clean of a dirty line");
      dirty[geom.bank_of(lines[4])] += 1;

      // Corrected word on a hit
      if (env.build.has_ecc) begin
        ecc.flip(lines[5], find_way(lines[5]), 3, 17);
        load(0, lines[5], 3);
        env.wait_idle();
        hits[geom.bank_of(lines[5])] += 1;
        corrected[geom.bank_of(lines[5])] += 1;
      end

      // Uncorrectable word on a hit, answered ECC_ERR
      if (env.build.has_ecc) begin
        int way = find_way(lines[6]);
        ecc.flip(lines[6], way, 2, 5);
        ecc.flip(lines[6], way, 2, 40);
        model.ecc_bad[lines[6]] = 1;
        load(1, lines[6], 2);
        env.wait_idle();
        if (last(1, lines[6]).rsp_status != CL2_STATUS_ECC_ERR)
          fail($sformatf("load of %h with an uncorrectable word answered %0d", lines[6], last(1, lines[6]).rsp_status));
        hits[geom.bank_of(lines[6])] += 1;
        uncorrectable[geom.bank_of(lines[6])] += 1;
      end
      env.wait_cycles(8);

      // Counts against the script and the ports
      for (int c = 0; c < CL2_NCORE; c++) begin
        read_count(REG_PERF_CORE_REQ + 12'(8 * c), count);
        if (count != seen_req[c]) fail($sformatf("PERF_CORE_REQ%0d %0d, %0d requests seen", c, count, seen_req[c]));
      end
      for (int p = 0; p < 2; p++) begin
        read_count(REG_PERF_AXI_RD + 12'(16 * p), count);
        if (count != seen_ar[p]) fail($sformatf("PERF_AXI_RD%0d %0d, %0d AR handshakes seen", p, count, seen_ar[p]));
        read_count(REG_PERF_AXI_WR + 12'(16 * p), count);
        if (count != seen_aw[p]) fail($sformatf("PERF_AXI_WR%0d %0d, %0d AW handshakes seen", p, count, seen_aw[p]));
      end
      for (int b = 0; b < geom.banks; b++) begin
        int expected[PEV_COUNT];
        longint predicted[2];
        expected[PEV_HIT] = hits[b];
        expected[PEV_MISS] = misses[b];
        expected[PEV_EVICT] = evictions[b];
        expected[PEV_DIRTY_WB] = dirty[b];
        expected[PEV_SNOOP] = snoops[b];
        expected[PEV_FORWARD] = forwards[b];
        expected[PEV_ECC_CORR] = corrected[b];
        expected[PEV_ECC_UNCORR] = uncorrectable[b];
        if (seen_snoops[b] != snoops[b])
          fail($sformatf("bank %0d: %0d snoops at the core ports, %0d in the script", b, seen_snoops[b], snoops[b]));
        if (seen_aw_bank[b] != dirty[b])
          fail($sformatf("bank %0d: %0d memory writes at the port, %0d in the script", b, seen_aw_bank[b], dirty[b]));
        for (int e = 0; e < PEV_COUNT; e++) begin
          read_count(perf_bank(b, e), count);
          if (e == PEV_WP_RIGHT || e == PEV_WP_WRONG) predicted[e - PEV_WP_RIGHT] = count;
          else if (count != expected[e]) begin
            $display("PERF_BANK%0d_%0d %0d, expected %0d", b, e, count, expected[e]);
            if (wrong == "") wrong = $sformatf("PERF_BANK%0d_%0d %0d, expected %0d", b, e, count, expected[e]);
          end
        end
        $display("bank %0d: hits %0d misses %0d evictions %0d writes %0d snoops %0d forwards %0d prediction %0d/%0d", b,
                 hits[b], misses[b], evictions[b], dirty[b], snoops[b], forwards[b], predicted[0], predicted[1]);
      end
      if (env.build.has_ecc) begin
        env.apb.read(REG_CNT_ECC_CORR, value);
        if (value != 1) fail($sformatf("CNT_ECC_CORR %0d after one corrected line", value));
        env.apb.read(REG_CNT_ECC_UNCORR, value);
        if (value != 1) fail($sformatf("CNT_ECC_UNCORR %0d after one uncorrectable line", value));

        // The line with the error leaves the L2, written as read
        model.line(lines[6]).latest = ecc.stored_data(lines[6], find_way(lines[6]));
        mnt_command(MNT_CLEAN_INV_ADDR, lines[6]);
        mnt_wait(status, "clean and invalidate of the line with an uncorrectable word");
        if (status != CL2_STATUS_ECC_ERR)
          fail($sformatf("OP_STATUS %0d for a line with an uncorrectable word", status));
        model.ecc_bad.delete(lines[6]);
      end

      // 48-bit count across the carry, with the high half kept by the low-half read
      env.apb.write(REG_PERF_CORE_REQ + 12'(8 * 1) + 4, 32'h5);
      env.apb.write(REG_PERF_CORE_REQ + 12'(8 * 1), 32'hFFFF_FFFF);
      expect_reg(REG_PERF_CORE_REQ + 12'(8 * 1), 32'hFFFF_FFFF, "PERF_CORE_REQ1 low half before the carry");
      load(1, fresh_line(1, 1));
      env.wait_idle();
      expect_reg(REG_PERF_CORE_REQ + 12'(8 * 1) + 4, 32'h5, "PERF_CORE_REQ1 high half right after the low half");
      expect_reg(REG_PERF_CORE_REQ + 12'(8 * 1) + 4, 32'h6, "PERF_CORE_REQ1 high half read alone");
      expect_reg(REG_PERF_CORE_REQ + 12'(8 * 1), 32'h0, "PERF_CORE_REQ1 low half after the carry");
      expect_reg(REG_PERF_CORE_REQ + 12'(8 * 1) + 4, 32'h6, "PERF_CORE_REQ1 high half after the carry");

      // FREEZE
      watched = '{REG_PERF_CORE_REQ + 12'(8 * 2), REG_PERF_AXI_RD + 12'(16 * geom.port_of(lines[2])),
                  perf_bank(geom.bank_of(lines[2]), PEV_MISS)};
      foreach (watched[i]) begin
        read_count(watched[i], count);
        earlier.push_back(count);
      end
      env.apb.write(REG_PERF_CTRL, 32'h1);
      load(2, fresh_line(geom.bank_of(lines[2]), 2));
      env.wait_idle();
      env.apb.write(REG_PERF_CTRL, 32'h0);
      env.wait_cycles(8);
      foreach (watched[i]) begin
        read_count(watched[i], count);
        if (count != earlier[i])
          fail($sformatf("counter %h went from %0d to %0d while frozen", watched[i], earlier[i], count));
      end
      load(2, fresh_line(geom.bank_of(lines[2]), 2));
      env.wait_idle();
      foreach (watched[i]) begin
        read_count(watched[i], count);
        if (count != earlier[i] + 1)
          fail($sformatf("counter %h went from %0d to %0d for one miss after FREEZE cleared", watched[i], earlier[i],
                         count));
      end

      // CLEAR
      env.apb.write(REG_PERF_CTRL, 32'h2);
      foreach (watched[i]) begin
        read_count(watched[i], count);
        if (count != 0) fail($sformatf("counter %h reads %0d after CLEAR", watched[i], count));
      end
      if (env.build.has_ecc) begin
        env.apb.read(REG_CNT_ECC_CORR, value);
        if (value != 1) fail($sformatf("CNT_ECC_CORR %0d after a performance counter CLEAR", value));
        clear_errors();
      end

      // Event counts are reported last, so that the register checks above run in any case
      if (wrong != "") fail(wrong);
      env.finish();
    endtask

    // TWO ERRORS IN ONE CYCLE
    // Fill bus errors in banks 0 and 2, which sit on different AXI ports,
    // with the error beats moved against each other by the memory latency.
    // Both are counted. The earlier one is logged, and the lower bank when
    // the beats fall in one cycle. Identical banks are taken to report an
    // error beat with the same delay.
    task test_errlog_two_banks();
      int together = 0;
      int shifts[$] = '{-2, -1, 0, 1, 2, 0};
      if (geom.banks < 4) fail("the test needs banks on both AXI ports");
      set_latency(40, 40);
      foreach (env.mems[p]) env.mems[p].beat1_error_only = 1;
      bring_up();
      foreach (shifts[round]) begin
        line_t low = fresh_line(0, round % geom.sets);
        line_t high = fresh_line(2, round % geom.sets);
        int logged_bank;
        cl2_err_regs regs;
        bit [31:0] overflow;
        string what = $sformatf("round %0d, port 1 latency shifted by %0d", round, shifts[round]);
        clear_errors();
        env.apb.write(REG_ERR_OVERFLOW, 0);
        env.mems[1].min_latency = 40 + shifts[round];
        env.mems[1].max_latency = 40 + shifts[round];
        foreach (env.mems[p]) env.mems[p].fill_error_pct = 100;
        error_beat = '{-1, -1};
        load(0, low);
        load(1, high);
        env.wait_idle();
        foreach (env.mems[p]) env.mems[p].fill_error_pct = 0;
        if (error_beat[0] < 0 || error_beat[1] < 0) fail({what, ": an error beat is missing"});
        together += (error_beat[0] == error_beat[1]);
        logged_bank = (error_beat[1] < error_beat[0]) ? 2 : 0;

        read_errors(regs);
        env.apb.read(REG_ERR_OVERFLOW, overflow);
        $display("%s: error beats at %0d and %0d, ERR_INFO %h, overflow %0d", what, error_beat[0], error_beat[1],
                 regs.info, overflow);
        if (regs.bus != 2) fail($sformatf("%s: CNT_BUS_ERR %0d, two fill errors", what, regs.bus));
        if (overflow != 1) fail($sformatf("%s: ERR_OVERFLOW %0d, one event not logged", what, overflow));
        if (regs.corrected + regs.uncorrectable + regs.bus + regs.protocol != 1 + overflow)
          fail($sformatf("%s: counters do not add up to the logged event and the overflow", what));
        if (regs.status[4:0] != 5'b00100) fail($sformatf("%s: INT_STATUS %h", what, regs.status));
        expect_log(what, LOG_FILL_BUS, logged_bank == 0 ? low : high);
        if (last(0, low).rsp_status != CL2_STATUS_BUS_ERR || last(1, high).rsp_status != CL2_STATUS_BUS_ERR)
          fail({what, ": a failed fill was not answered BUS_ERR"});
      end
      if (together == 0) fail("the two error beats never fell in one cycle");
      clear_errors();
      env.apb.write(REG_ERR_OVERFLOW, 0);
      foreach (env.mems[p]) env.mems[p].beat1_error_only = 0;
      set_latency(4, 30);
      env.finish();
    endtask

    // PREFETCH
    function line_t page_line(longint page, int offset);
      return (line_t'(page) << 6) | line_t'(offset);
    endfunction

    function bit [31:0] pf_ctrl(bit enable, int degree, int distance);
      return {20'h0, 4'(distance), 1'b0, 3'(degree), 3'b0, enable};
    endfunction

    // Prefetch ARs since index start must be exactly the expected lines
    function void expect_prefetches(int start, line_t expected[$], string what);
      bit wanted[line_t];
      foreach (expected[i]) wanted[expected[i]] = 1;
      for (int i = start; i < pf_lines.size(); i++) begin
        if (!wanted.exists(pf_lines[i])) fail($sformatf("%s: prefetch of %h not expected", what, pf_lines[i]));
        wanted.delete(pf_lines[i]);
      end
      foreach (wanted[la]) fail($sformatf("%s: no prefetch of %h", what, la));
    endfunction

    // Misses one at a time. Only the core itself is waited for, so that
    // other traffic may go on meanwhile.
    task automatic train(int core, longint page, int offsets[$]);
      foreach (offsets[i]) begin
        load(core, page_line(page, offsets[i]));
        do env.wait_cycles(1); while (!env.agents[core].idle());
        env.wait_cycles(40);
      end
      env.wait_idle();
    endtask

    // Demand loads of prefetched lines hit: no AR of their own, the fill
    // came first. A bank may report such a hit for training, so later
    // windows may go out meanwhile.
    task automatic demand_prefetched(int core, longint page, int offsets[$], string what);
      foreach (offsets[i]) begin
        line_t la = page_line(page, offsets[i]);
        longint asked = env.cycle;
        if (!first_ar.exists(la) || first_ar[la] >= asked)
          fail($sformatf("%s: no fill of %h ahead of its demand", what, la));
        load(core, la);
        env.wait_idle();
        env.wait_cycles(40);
        env.wait_idle();
        if (ar_count[la] != 1) fail($sformatf("%s: the demand of the prefetched %h read memory", what, la));
      end
    endtask

    // The worked examples of the training rules, with distance 2 and degree 3
    task test_pf_stride();
      longint stride_page = 64'h40_0000 + longint'($urandom_range(4095));
      longint stream_page = stride_page + 1;
      int mark;
      longint issued = 0, prefetch_hits = 0;
      line_t none[$];
      if (!env.build.has_prefetch) fail("the build has no prefetcher");
      set_latency(20, 20);
      env.knobs.drop_on_shared_pct = 0;
      bring_up();
      env.apb.write(REG_PF_CTRL, pf_ctrl(1, 3, 2));
      env.apb.write(REG_PF_CTRL + 4, pf_ctrl(1, 3, 2));

      // Stride of 3
      train(0, stride_page, '{4, 7, 10});
      expect_prefetches(0, none, "stride of 3 after three misses");
      mark = pf_lines.size();
      train(0, stride_page, '{13});
      expect_prefetches(mark, '{page_line(stride_page, 19), page_line(stride_page, 22), page_line(stride_page, 25)},
                        "stride of 3, miss at 13");
      mark = pf_lines.size();
      train(0, stride_page, '{16});
      expect_prefetches(mark, '{page_line(stride_page, 28)}, "stride of 3, miss at 16");
      demand_prefetched(0, stride_page, '{19, 22, 25, 28}, "stride");

      // Stream
      mark = pf_lines.size();
      train(1, stream_page, '{4, 5, 6});
      expect_prefetches(mark, '{page_line(stream_page, 8), page_line(stream_page, 9), page_line(stream_page, 10)},
                        "stream, misses at 4, 5 and 6");
      mark = pf_lines.size();
      train(1, stream_page, '{7});
      expect_prefetches(mark, '{page_line(stream_page, 11)}, "stream, miss at 7");
      demand_prefetched(1, stream_page, '{8, 9, 10, 11}, "stream");

      // A window ends at the page boundary
      mark = pf_lines.size();
      train(0, stream_page + 10, '{45, 50, 55, 60});
      expect_prefetches(mark, none, "stride of 5 with its window past the page");
      train(0, stream_page + 20, '{57, 58, 59});
      expect_prefetches(mark, '{page_line(stream_page + 20, 61), page_line(stream_page + 20, 62),
                                page_line(stream_page + 20, 63)}, "stream at the end of a page");
      mark = pf_lines.size();
      train(0, stream_page + 20, '{60});
      expect_prefetches(mark, none, "stream with its window past the page");
      demand_prefetched(0, stream_page + 20, '{61, 62, 63}, "stream at the end of a page");

      if (env.build.has_counters) begin
        for (int b = 0; b < geom.banks; b++) begin
          longint count;
          read_count(perf_bank(b, PEV_PF_ISSUED), count);
          issued += count;
          read_count(perf_bank(b, PEV_PF_HIT), count);
          prefetch_hits += count;
        end
        if (issued != pf_lines.size()) fail($sformatf("prefetch issued counters add up to %0d, %0d prefetch fills seen",
                                                      issued, pf_lines.size()));
        if (prefetch_hits != 11) fail($sformatf("prefetch hit counters add up to %0d, 11 demands of prefetched lines",
                                                prefetch_hits));
      end
      $display("%0d prefetches", pf_lines.size());
      env.finish();
    endtask

    // Loads of fresh lines from cores 1 to 7 keep the MSHRs of every bank busy
    task automatic pressure(int lines_per_core);
      int sent[CL2_NCORE];
      bit more;
      do begin
        more = 0;
        for (int c = 1; c < CL2_NCORE; c++) begin
          if (sent[c] >= lines_per_core) continue;
          more = 1;
          if (env.agents[c].ops.size() < 2) begin
            line_t la = fresh_line($urandom_range(geom.banks - 1), $urandom_range(geom.sets - 1));
            env.agents[c].push(l1_op(OP_LOAD, la));
            sent[c] += 1;
          end
        end
        env.wait_cycles(1);
      end while (more);
      env.wait_idle();
    endtask

    // PF_THRESHOLD: no prefetch with 0, and none taken by a bank whose fills
    // in flight (a lower bound on its busy MSHRs) stayed at the threshold
    task test_pf_backoff();
      longint page = 64'h50_0000 + longint'($urandom_range(4095));
      int mark, under_load_open;
      if (!env.build.has_prefetch) fail("the build has no prefetcher");
      set_latency(20, 20);
      env.knobs.drop_on_shared_pct = 0;
      bring_up();
      env.apb.write(REG_PF_CTRL, pf_ctrl(1, 3, 2));

      // Threshold 0 offers nothing
      env.apb.write(REG_PF_THRESHOLD, 0);
      train(0, page, '{4, 7, 10, 13});
      env.wait_cycles(200);
      if (pf_lines.size() != 0) fail($sformatf("%0d prefetches with PF_THRESHOLD 0", pf_lines.size()));
      env.apb.write(REG_PF_THRESHOLD, 24);
      env.wait_cycles(100);
      env.wait_idle();
      foreach (pf_lines[i])
        if (!(pf_lines[i] inside {page_line(page, 19), page_line(page, 22), page_line(page, 25)}))
          fail($sformatf("prefetch of %h after PF_THRESHOLD went up", pf_lines[i]));

      // Under load with the widest threshold, prefetches go out
      env.apb.write(REG_PF_THRESHOLD, 32);
      set_latency(200, 260);
      pf_watch_threshold = 2;
      mark = pf_lines.size();
      fork
        pressure(40);
        begin
          env.wait_cycles(300);
          train(0, page + 1, '{4, 7, 10, 13, 16, 19, 22});
        end
      join
      under_load_open = pf_under_load;
      $display("threshold 32 under load: %0d prefetches, %0d with two fills in flight in their bank",
               pf_lines.size() - mark, under_load_open);
      if (under_load_open == 0) fail("no prefetch under load with PF_THRESHOLD 32, so the threshold cannot be told");

      // The same load with threshold 2
      env.apb.write(REG_PF_THRESHOLD, 2);
      pf_under_load = 0;
      mark = pf_lines.size();
      fork
        pressure(40);
        begin
          env.wait_cycles(300);
          train(0, page + 2, '{4, 7, 10, 13, 16, 19, 22});
        end
      join
      env.wait_cycles(200);
      env.wait_idle();
      $display("threshold 2 under load: %0d prefetches, %0d with two fills in flight in their bank",
               pf_lines.size() - mark, pf_under_load);
      if (pf_under_load != 0)
        fail($sformatf("%0d prefetches taken by a bank with at least two fills in flight for %0d cycles", pf_under_load,
                       pf_window));
      if (pf_lines.size() == mark) fail("no prefetch after the load with PF_THRESHOLD 2");
      pf_watch_threshold = -1;
      env.apb.write(REG_PF_THRESHOLD, 24);
      set_latency(4, 30);
      env.finish();
    endtask

    // Random strides and streams from every core with prefetching on, mixed
    // with stores and evictions on shared lines
    task test_pf_random();
      line_t pool[$];
      longint pages[CL2_NCORE];
      int position[CL2_NCORE];
      int step[CL2_NCORE];
      int ops = arg("ops", 400);
      int issued[CL2_NCORE];
      bit more;
      if (!env.build.has_prefetch) fail("the build has no prefetcher");
      set_latency(2, 60);
      env.knobs.evict_permille = 4;
      env.knobs.credit_delay = 2;
      env.knobs.ack_delay = 3;
      env.knobs.snoop_delay = 2;
      env.knobs.drop_on_shared_pct = 20;
      bring_up();
      for (int c = 0; c < CL2_NCORE; c++)
        env.apb.write(REG_PF_CTRL + 12'(4 * c), pf_ctrl(1, $urandom_range(7, 1), $urandom_range(4, 1)));
      env.apb.write(REG_PF_THRESHOLD, arg("threshold", 24));
      env.make_pool(pool, arg("pool", 48), geom.sets < 4 ? geom.sets : 4, geom.banks);
      foreach (pages[c]) begin
        pages[c] = 64'h60_0000 + longint'($urandom_range(255)) * 8 + c;
        position[c] = $urandom_range(63);
        step[c] = $urandom_range(1) ? 1 : -1;
      end
      do begin
        more = 0;
        foreach (env.agents[c]) begin
          if (issued[c] >= ops) continue;
          more = 1;
          if (env.agents[c].ops.size() < 3 && $urandom_range(1) == 0) begin
            int roll = $urandom_range(99);
            line_t la;
            op_kind_t kind = OP_LOAD;
            if (roll < 55) begin
              if ($urandom_range(99) < 5) begin
                int strides[$] = '{1, -1, 2, 3, -2, 5};
                step[c] = strides[$urandom_range(strides.size() - 1)];
              end
              position[c] += step[c];
              if (position[c] < 0 || position[c] > 63) begin
                pages[c] += CL2_NCORE;
                position[c] = (step[c] > 0) ? 0 : 63;
              end
              la = page_line(pages[c], position[c]);
              if ($urandom_range(99) < 25) kind = OP_STORE;
            end else begin
              la = pool[$urandom_range(pool.size() - 1)];
              if (roll < 70) kind = OP_STORE;
              else if (roll < 78) kind = OP_EVICT;
            end
            env.agents[c].push(l1_op(kind, la, $urandom_range(WORDS - 1)));
            issued[c] += 1;
          end
        end
        env.wait_cycles(1);
      end while (more);
      env.wait_idle();
      $display("%0d prefetch fills", pf_lines.size());
      if (pf_lines.size() == 0) fail("no prefetch fill in the run");
      env.finish();
    endtask

    // END POINT TESTS
    function void memory_stress();
      set_latency(arg("min_latency", 2), arg("max_latency", 120));
      foreach (env.mems[p]) begin
        env.mems[p].ar_ready_pct = 70;
        env.mems[p].aw_ready_pct = 60;
        env.mems[p].w_ready_pct = 70;
        env.mems[p].r_gap_pct = 20;
      end
    endfunction

    function void memory_calm();
      set_latency(4, 30);
      foreach (env.mems[p]) begin
        env.mems[p].ar_ready_pct = 100;
        env.mems[p].aw_ready_pct = 100;
        env.mems[p].w_ready_pct = 100;
        env.mems[p].r_gap_pct = 0;
        env.memory_at_b.b_delay[p] = 0;
      end
    endfunction

    // Sends a command, waits for its end and checks that the end was seen
    task automatic mnt_checked(bit [2:0] op, line_t la, int way, output bit [1:0] status, input string what);
      int ops = end_ops;
      mnt_command(op, la, way);
      mnt_wait(status, what);
      if (end_ops != ops + 1) fail({what, ": no rising irq at the end"});
      if (end_bus_error && status != CL2_STATUS_BUS_ERR)
        fail($sformatf("%s: OP_STATUS %0d after an error B of a covered write", what, status));
      if (!end_bus_error && !end_bus_edge && status == CL2_STATUS_BUS_ERR)
        fail({what, ": OP_STATUS BUS_ERR with no error B of a covered write"});
    endtask

    // Way a by-way command names for a pool line: the line's own way when
    // it is cached, any way otherwise
    function int way_for(line_t la);
      int way = ecc.way_of(la);
      return way >= 0 ? way : $urandom_range(15);
    endfunction

    // By-address and by-way operations, one at a time, under random core and
    // I/O traffic with a slow memory that holds back its ready signals
    task test_mnt_end_random();
      line_t pool[$];
      int ops = arg("ops", 800);
      int bursts = arg("io_bursts", 300);
      int counts[4];
      int sent = 0;
      bit traffic_done = 0;
      memory_stress();
      env.knobs.evict_permille = 4;
      env.knobs.credit_delay = 2;
      env.knobs.ack_delay = 3;
      env.knobs.snoop_delay = 2;
      env.knobs.drop_on_shared_pct = 20;
      io_setup();
      io.w_early_pct = 20;
      bring_up();
      env.apb.write(REG_INT_ENABLE, INT_MNT_DONE);
      env.make_pool(pool, arg("pool", 64), geom.sets < 4 ? geom.sets : 4, geom.banks);
      end_watch = 1;
      fork
        begin
          env.random_traffic(pool, ops, 40, 8, 0);
          traffic_done = 1;
        end
        while (sent < bursts && !traffic_done) begin
          bit write = $urandom_range(99) < 60;
          io.push(io_gen.make(write, pool[$urandom_range(pool.size() - 1)], 6'($urandom_range(3) + (write ? 32 : 0))));
          sent++;
          env.wait_cycles($urandom_range(2 * ops / (bursts > 0 ? bursts : 1)));
        end
        while (!traffic_done) begin
          bit [2:0] op = 3'($urandom_range(3));
          line_t la = pool[$urandom_range(pool.size() - 1)];
          int way = way_for(la);
          line_t reached[$];
          bit [1:0] status;
          string what = $sformatf("operation %0d, %s of %h way %0d", end_ops, mnt_name(op), la, way);
          env.wait_cycles($urandom_range(40));
          if (op[1]) begin
            foreach (pool[i])
              if (geom.bank_of(pool[i]) == geom.bank_of(la) && geom.set_of(pool[i]) == geom.set_of(la))
                reached.push_back(pool[i]);
          end else reached.push_back(la);
          if (!op[0]) foreach (reached[i]) model.clean_begin(reached[i]);
          mnt_checked(op, la, way, status, what);
          if (!op[0]) foreach (reached[i]) model.clean_end(reached[i]);
          if (status != CL2_STATUS_OKAY) fail($sformatf("%s: OP_STATUS %0d", what, status));
          counts[op]++;
        end
      join
      end_watch = 0;
      env.wait_idle();
      end_report("operations under traffic");
      io.report();
      $display("operations by kind %p", counts);
      foreach (counts[op]) if (counts[op] < 5) fail($sformatf("only %0d of the %s operations", counts[op], mnt_name(3'(op))));
      if (end_lines_taken + end_lines_later < 40) fail("too few lines checked against memory at the ends");
      if (end_rows_checked < 10) fail("too few by-way rows checked against memory at the ends");
      if (io.writes_done == 0) fail("no I/O write during the run");
      memory_calm();
      env.finish();
    endtask

    // Maintenance writes answered SLVERR and DECERR, each held back by
    // memory for a while: BUS_ERR, a logged writeback bus error, and an end
    // after the B
    task test_mnt_write_error();
      bit [1:0] codes[2] = '{AXI_SLVERR, AXI_DECERR};
      set_latency(4, 30);
      env.knobs.drop_on_shared_pct = 0;
      bring_up();
      env.apb.write(REG_INT_ENABLE, INT_MNT_DONE);
      end_watch = 1;
      for (int round = 0; round < 8; round++) begin
        bit [1:0] code = codes[round % 2];
        bit [2:0] op = 3'(round / 2);
        int core = round % CL2_NCORE;
        line_t la = fresh_line(round % geom.banks, round % geom.sets);
        int port = geom.port_of(la);
        int way, guard = 0;
        bit [31:0] value;
        bit [1:0] status;
        cl2_err_regs regs;
        longint answered;
        string what = $sformatf("round %0d, %s of %h answered %0d", round, mnt_name(op), la, code);

        // Dirty in the L2 only, or modified in a core
        if (round % 4 < 2) uncached_line(la, 1, core);
        else store(core, la, $urandom_range(WORDS - 1));
        env.wait_idle();
        way = find_way(la);
        clear_errors();
        env.memory_at_b.forced_resp[la] = code;
        env.memory_at_b.b_delay[port] = 60;
        if (!op[0]) model.clean_begin(la);
        mnt_command(op, la, way);

        // BUSY stays up while the B is held
        while (!written_not_answered(port, la) && guard++ < 2000)
          env.wait_cycles(1);
        if (guard >= 2000) fail({what, ": the maintenance write never sent its W beats"});
        env.apb.read(REG_MNT_STATUS, value);
        if (!value[0] && written_not_answered(port, la))
          fail($sformatf("%s: MNT_STATUS %h with the write's B held", what, value));
        mnt_wait(status, what);
        if (!op[0]) model.clean_end(la);
        env.memory_at_b.b_delay[port] = 0;

        answered = env.memory_at_b.last_b(la);
        if (answered < 0) fail({what, ": no B for the maintenance write"});
        if (env.memory_at_b.forced_resp.exists(la)) fail({what, ": the error was never answered"});
        if (end_cycle <= answered) fail($sformatf("%s: ended at %0d, B at %0d", what, end_cycle, answered));
        if (status != CL2_STATUS_BUS_ERR) fail($sformatf("%s: OP_STATUS %0d, BUS_ERR expected", what, status));
        if (end_cycle - answered < 3)
          fail($sformatf("%s: the error B at %0d came too close to the end at %0d", what, answered, end_cycle));
        expect_log(what, LOG_WB_BUS, la);
        read_errors(regs);
        if (regs.bus != 1) fail($sformatf("%s: CNT_BUS_ERR %0d", what, regs.bus));
        if (!regs.status[3]) fail($sformatf("%s: INT_STATUS %h, writeback bus error bit not set", what, regs.status));
        clear_errors();
        evict_all();

        // A failed write is not repeated, so the cleaned line leaves without one
        if (!op[0]) begin
          int writes;
          evict_from_l2(la, writes);
          if (writes != 0) fail($sformatf("%s: %0d memory writes evicting the line after the failed clean", what, writes));
        end

        // The next operation on the line ends OKAY again
        mnt_checked(MNT_CLEAN_INV_ADDR, la, 0, status, {what, ", then a clean and invalidate"});
        if (status != CL2_STATUS_OKAY) fail($sformatf("%s: a later operation ended %0d", what, status));
        clear_errors();
      end
      end_watch = 0;
      end_report("write errors");
      if (env.memory_at_b.errors_forced != 8)
        fail($sformatf("%0d writes answered with an error, 8 expected", env.memory_at_b.errors_forced));
      env.finish();
    endtask

    function bit written_not_answered(int port, line_t la);
      foreach (env.memory_at_b.open[port][id])
        if (env.memory_at_b.open[port][id].line == la && env.memory_at_b.open[port][id].last_w >= 0) return 1;
      return 0;
    endfunction

    // A flush while the I/O port writes whole and partial lines. Lines made
    // dirty by I/O writes and core stores before the flush must be current in
    // memory at its end, each byte either as it was at the start or as a
    // later write left it.
    task test_flush_io_writes();
      line_t pool[$];
      int rounds = arg("flushes", 3);
      bit flushing;
      int full = 0, partial = 0;
      if (!env.build.has_io) fail("the test needs the I/O-coherent port");
      memory_stress();
      env.knobs.credit_delay = 2;
      env.knobs.ack_delay = 3;
      env.knobs.snoop_delay = 2;
      io_setup();
      io.w_early_pct = 20;
      io_gen.partial_pct = 50;
      io_gen.stray_strobe_pct = 0;
      bring_up();
      env.apb.write(REG_INT_ENABLE, INT_FLUSH_DONE);
      env.make_pool(pool, arg("pool", 96), geom.sets < 8 ? geom.sets : 8, geom.banks);
      flush_watch = 1;
      for (int round = 0; round < rounds; round++) begin
        // Dirty lines from the I/O port and the cores
        foreach (pool[i]) begin
          int roll = $urandom_range(99);
          if (roll < 30) begin
            io.push(full_line_write(pool[i], 6'(32 + i % 8)));
            full++;
          end else if (roll < 50) begin
            io.push(io_gen.make(1, pool[i], 6'(32 + i % 8)));
            partial++;
          end else if (roll < 70) store(i % CL2_NCORE, pool[i], $urandom_range(WORDS - 1));
        end
        env.wait_idle();

        flush_started = 0;
        flush_checked = 0;
        flushing = 1;
        fork
          begin
            run_flush($sformatf("flush %0d with I/O writes", round));
            flushing = 0;
          end
          while (flushing) begin
            line_t la = pool[$urandom_range(pool.size() - 1)];
            if ($urandom_range(1)) begin
              io.push(full_line_write(la, 6'(32 + $urandom_range(7))));
              full++;
            end else begin
              io.push(io_gen.make(1, la, 6'(32 + $urandom_range(7))));
              partial++;
            end
            if ($urandom_range(3) == 0) store($urandom_range(CL2_NCORE - 1), pool[$urandom_range(pool.size() - 1)],
                                              $urandom_range(WORDS - 1));
            env.wait_cycles($urandom_range(30, 4));
          end
        join
        if (!flush_checked) fail("irq did not rise at the end of the flush");
        env.wait_idle();
        evict_all();
      end
      flush_watch = 0;
      end_report("flushes with I/O writes");
      io.report();
      $display("I/O writes: %0d whole lines, %0d random (partial among them)", full, partial);
      if (end_lines_taken == 0) fail("no line dirty at a flush start was checked");
      if (end_lines_io == 0) fail("no line written by the I/O port during a flush was checked");
      if (io.stat_partial == 0) fail("no partial I/O write");
      memory_calm();
      env.finish();
    endtask

    function cl2_io_xfer full_line_write(line_t la, bit [5:0] id);
      cl2_io_xfer xfer = io_burst(1, {la, 6'b0}, 2, 5, AXI_INCR, id);
      foreach (xfer.strb[n]) xfer.strb[n] = '1;
      return xfer;
    endfunction

    function cl2_axi_read completed_fill(line_t la);
      cl2_axi_memory mem = env.mems[geom.port_of(la)];
      for (int i = mem.completed.size() - 1; i >= 0; i--) if (mem.completed[i].line == la) return mem.completed[i];
      return null;
    endfunction

    // By-way operations on a way that a miss in flight has taken. With the
    // way empty the operation ends at once. With a dirty line there, the
    // operation works on that victim, waits for its B and for the install,
    // and leaves the new line alone.
    task test_mnt_way_miss();
      set_latency(150, 200);
      env.knobs.drop_on_shared_pct = 0;
      bring_up();
      env.apb.write(REG_INT_ENABLE, INT_MNT_DONE);
      end_watch = 1;
      for (int round = 0; round < 16; round++) begin
        bit [2:0] op = round % 2 ? MNT_CLEAN_INV_WAY : MNT_CLEAN_WAY;
        bit writes_line = (round / 2) % 2;
        bit victim = (round / 4) % 2;
        int bank = round % geom.banks;
        int set = (round / 4) % geom.sets;
        line_t la = fresh_line(bank, set);
        line_t old = fresh_line(bank, set);
        int core = 3;
        int port = geom.port_of(la);
        int way, guard = 0;
        bit [1:0] status;
        mesi_t granted;
        longint answered;
        cl2_axi_read fill;
        string kind = writes_line ? "store" : "load";
        string what = $sformatf("round %0d, %s of the way a %s of %h took, %s", round, mnt_name(op), kind, la,
                                victim ? "from a dirty line" : "empty");

        // The way, empty or holding a dirty line with no L1 copy
        if (victim) begin
          uncached_line(old, 1, 0);
          way = find_way(old);
          env.memory_at_b.b_delay[port] = 100;
        end else way = ecc.free_way(bank, set);
        if (way < 0) fail({what, ": no free way in the set"});

        env.apb.write(REG_PART_MASK_CORE + 12'(4 * core), 32'(1) << way);
        if (writes_line) store(core, la, $urandom_range(WORDS - 1));
        else load(core, la, $urandom_range(WORDS - 1));
        while (!fill_requested(la) && guard++ < 400) env.wait_cycles(1);
        if (guard >= 400) fail({what, ": no fill"});
        if (victim && ecc.way_of(old) != way) fail({what, ": the tags no longer hold the victim while the fill is out"});
        if (!victim && ecc.way_valid(bank, set, way)) fail({what, ": the way shows a line while the fill is out"});
        snoops.delete();
        mnt_checked(op, la, way, status, what);
        env.wait_idle();
        env.memory_at_b.b_delay[port] = 0;
        env.apb.write(REG_PART_MASK_CORE + 12'(4 * core), 0);
        fill = completed_fill(la);
        granted = writes_line ? MESI_M : MESI_E;

        if (status != CL2_STATUS_OKAY) fail($sformatf("%s: OP_STATUS %0d", what, status));
        if (last(core, la).rsp_status != CL2_STATUS_OKAY) fail({what, ": the miss was not answered OKAY"});
        if (fill == null) fail({what, ": the fill is not complete"});
        if (victim) begin
          answered = env.memory_at_b.last_b(old);
          if (answered < 0) fail({what, ": the victim was never written"});
          if (end_cycle <= answered) fail($sformatf("%s: ended at %0d, B of the victim at %0d", what, end_cycle, answered));
          if (end_cycle <= fill.first_r_cycle)
            fail($sformatf("%s: ended at %0d, before the fill's first R beat at %0d", what, end_cycle, fill.first_r_cycle));
          if (env.memory_at_b.value(old, end_cycle) != model.latest(old))
            fail({what, ": memory as of B does not hold the victim at the end"});
        end else if (end_cycle >= fill.first_r_cycle)
          fail($sformatf("%s: ended at %0d, after the fill's first R beat at %0d", what, end_cycle, fill.first_r_cycle));

        // The new line is not cleaned
        if (ecc.way_of(la) != way) fail({what, ": the new line is not in its way"});
        if (snoops_to(la, core) != 0) fail({what, ": the core was snooped for the new line"});
        if (env.agents[core].get_state(la) != granted)
          fail($sformatf("%s: the core holds the new line in %s", what, env.agents[core].get_state(la).name()));
        evict_all();
        if (env.memory_at_b.value(la) != cl2_ref_model::initial_data(la)) fail({what, ": the new line was written to memory"});
      end
      end_watch = 0;
      end_report("by-way operations on a way taken by a miss");
      set_latency(4, 30);
      env.finish();
    endtask

    // Every B held back 200 cycles after its last W beat: BUSY stays up and
    // no interrupt comes before the B, for each operation and for a flush
    task test_mnt_long_b();
      int hold = arg("b_hold", 200);
      int answered_before;
      bit [31:0] value;
      set_latency(4, 30);
      env.knobs.drop_on_shared_pct = 0;
      bring_up();
      env.apb.write(REG_INT_ENABLE, INT_MNT_DONE | INT_FLUSH_DONE);
      foreach (env.mems[p]) env.memory_at_b.b_delay[p] = hold;
      end_watch = 1;
      for (int round = 0; round < 8; round++) begin
        bit [2:0] op = 3'(round % 4);
        int core = round % CL2_NCORE;
        line_t la = fresh_line(round % geom.banks, round % geom.sets);
        int port = geom.port_of(la);
        int way, guard = 0, reads = 0;
        bit [1:0] status;
        longint answered;
        string what = $sformatf("round %0d, %s of %h", round, mnt_name(op), la);
        if (round < 4) uncached_line(la, 1, core);
        else store(core, la, $urandom_range(WORDS - 1));
        env.wait_idle();
        way = find_way(la);
        if (!op[0]) model.clean_begin(la);
        mnt_command(op, la, way);
        while (!written_not_answered(port, la) && guard++ < 2000) env.wait_cycles(1);
        if (guard >= 2000) fail({what, ": the maintenance write never sent its W beats"});
        while (written_not_answered(port, la)) begin
          env.apb.read(REG_MNT_STATUS, value);
          if (!value[0] && written_not_answered(port, la))
            fail($sformatf("%s: MNT_STATUS %h while the B is held", what, value));
          if (irq_rise > end_taken) fail($sformatf("%s: irq at %0d while the B is held", what, irq_rise));
          reads++;
        end
        mnt_wait(status, what);
        if (!op[0]) model.clean_end(la);
        answered = env.memory_at_b.last_b(la);
        if (status != CL2_STATUS_OKAY) fail($sformatf("%s: OP_STATUS %0d", what, status));
        if (end_cycle <= answered) fail($sformatf("%s: ended at %0d, B at %0d", what, end_cycle, answered));
        $display("%s: BUSY read high %0d times while the B was held, end %0d cycles after the B", what, reads,
                 end_cycle - answered);
        if (reads < 10) fail({what, ": too few status reads while the B was held"});
        if (!op[0]) keep_sharers(la);
        evict_all();
      end

      // A flush with dirty lines in every bank
      for (int i = 0; i < 16; i++) uncached_line(fresh_line(i % geom.banks, i % geom.sets), 1, i % CL2_NCORE);
      answered_before = env.memory_at_b.writes_answered;
      flush_watch = 1;
      flush_started = 0;
      flush_checked = 0;
      run_flush("flush with held B responses");
      if (!flush_checked) fail("irq did not rise at the end of the flush");
      if (env.memory_at_b.writes_answered == answered_before)
        fail("the flush wrote nothing");
      flush_watch = 0;
      end_watch = 0;
      end_report("held B responses");
      foreach (env.mems[p]) env.memory_at_b.b_delay[p] = 0;
      env.finish();
    endtask

    // A dirty line of the set goes to a victim entry whose write memory
    // holds back at AWREADY or at B, or which waits for the delayed
    // back-invalidation of the core holding it modified. A clean or clean
    // and invalidate by way of a clean line in another way of that set must
    // stay busy until the victim's B. The command comes after the write is
    // offered or the snoop reaches the core, or a few cycles after the AR of
    // the miss. The miss takes its victim entry at P4 and its AR reaches the
    // port a cycle later, so that AR is the earliest sign of the entry.
    //
    // Only the snooped rounds reach the victim entries at the command. In
    // the others the write is already in the AXI master, whose write fence
    // covers it.
    task test_mnt_set_victim();
      int hold = arg("hold", 150);
      set_latency(4, 30);
      env.knobs.drop_on_shared_pct = 0;
      bring_up();
      env.apb.write(REG_INT_ENABLE, INT_MNT_DONE);
      end_watch = 1;
      for (int round = 0; round < 24; round++) begin
        bit [2:0] op = round % 2 ? MNT_CLEAN_INV_WAY : MNT_CLEAN_WAY;
        bit snooped = round >= 16;
        bit hold_b = (round / 2) % 2 && !snooped;
        bit early = (round / 4) % 2;
        int lag = round % 4;
        int bank = round % geom.banks;
        int set = (round + round / geom.banks) % geom.sets;
        string held;
        line_t victim = fresh_line(bank, set);
        line_t kept = fresh_line(bank, set);
        line_t incoming = fresh_line(bank, set);
        int port = geom.port_of(victim);
        int core = round % 7;
        int victim_way, kept_way, guard = 0, reads = 0, ops;
        bit [31:0] row = 0, value;
        bit [1:0] status;
        longint answered;
        string what = $sformatf("round %0d, %s in bank %0d set %0d", round, mnt_name(op), bank, set);

        // Dirty victim, in the L2 only or modified in an L1, and a clean
        // line of the set that no L1 holds
        if (snooped) begin
          store(core, victim, $urandom_range(WORDS - 1));
          env.wait_idle();
        end else uncached_line(victim, 1, core);
        uncached_line(kept, 0, core);
        victim_way = find_way(victim);
        kept_way = find_way(kept);
        if (kept_way == victim_way) fail({what, ": both lines in one way"});
        held = snooped ? $sformatf("snoop of core %0d", core) : hold_b ? "B" : "AWREADY";
        what = $sformatf("round %0d, %s of way %0d (%h) in bank %0d set %0d, victim %h from way %0d held at %s, command %s",
                         round, mnt_name(op), kept_way, kept, bank, set, victim, victim_way, held,
                         early ? $sformatf("%0d cycles after the miss's AR", lag) : "after the hold begins");
        row[3:0] = 4'(kept_way);
        row[19:4] = 16'(set);
        row[25:24] = 2'(bank);
        env.apb.write(REG_MNT_ROW, row);
        cmd_line = kept;
        cmd_way = kept_way;

        // Core 7 misses into the victim's way
        if (snooped) env.knobs.snoop_delay = hold;
        else if (hold_b) env.memory_at_b.b_delay[port] = hold;
        else env.mems[port].aw_ready_pct = 0;
        env.apb.write(REG_PART_MASK_CORE + 12'(4 * 7), 32'(1) << victim_way);
        load(7, incoming);
        if (early) begin
          while (!last_ar.exists(incoming) && guard++ < 400) env.wait_cycles(1);
          if (guard >= 400) fail({what, ": the miss sent no AR"});
          env.wait_cycles(lag);
        end else if (snooped) begin
          while (env.agents[core].snoops.size() == 0 && guard++ < 400) env.wait_cycles(1);
          if (guard >= 400) fail({what, ": the back-invalidation never reached the core"});
        end else if (hold_b) begin
          while (!written_not_answered(port, victim) && guard++ < 400) env.wait_cycles(1);
          if (guard >= 400) fail({what, ": the victim's W beats never went out"});
        end else begin
          while (!(env.mems[port].vif.awvalid && line_t'(env.mems[port].vif.awaddr >> 6) == victim) && guard++ < 400)
            env.wait_cycles(1);
          if (guard >= 400) fail({what, ": the victim's write was never offered"});
        end
        if (env.memory_at_b.last_b(victim) >= 0) fail({what, ": the victim's B came before the command"});

        // BUSY stays high while the write is held
        irq_rise = -1;
        ops = end_ops;
        env.apb.write(REG_MNT_CMD, {29'h0, op});
        if (hold_b || snooped) begin
          guard = 0;
          while (env.memory_at_b.last_b(victim) < 0 && guard++ < 4 * hold) begin
            env.apb.read(REG_MNT_STATUS, value);
            if (!value[0] && env.memory_at_b.last_b(victim) < 0)
              fail($sformatf("%s: MNT_STATUS %h at %0d while the victim's B is held", what, value, env.cycle));
            reads++;
          end
          if (guard >= 4 * hold) fail({what, ": the victim's B never came"});
        end else begin
          longint release_at = env.cycle + hold;
          while (env.cycle < release_at) begin
            env.apb.read(REG_MNT_STATUS, value);
            if (!value[0]) fail($sformatf("%s: MNT_STATUS %h at %0d while AWREADY is held", what, value, env.cycle));
            reads++;
          end
          env.mems[port].aw_ready_pct = 100;
        end
        if (irq_rise >= 0) fail($sformatf("%s: irq at %0d before the victim's B", what, irq_rise));
        mnt_wait(status, what);
        if (end_ops != ops + 1) fail({what, ": no rising irq at the end"});
        env.wait_idle();
        env.memory_at_b.b_delay[port] = 0;
        env.knobs.snoop_delay = 0;
        env.apb.write(REG_PART_MASK_CORE + 12'(4 * 7), 0);

        // Victim written and answered before the end
        answered = env.memory_at_b.last_b(victim);
        $display("%s: BUSY read high %0d times, victim's B at %0d, end at %0d", what, reads, answered, end_cycle);
        if (reads < 5) fail({what, ": too few status reads while the write was held"});
        if (status != CL2_STATUS_OKAY) fail($sformatf("%s: OP_STATUS %0d", what, status));
        if (answered < 0) fail({what, ": the victim was never written"});
        if (end_cycle <= answered) fail($sformatf("%s: ended at %0d, the victim's B at %0d", what, end_cycle, answered));
        if (env.memory_at_b.value(victim, end_cycle) != model.latest(victim))
          fail($sformatf("%s: memory as of B holds %h for the victim at the end, %h expected", what,
                         env.memory_at_b.value(victim, end_cycle), model.latest(victim)));
        if (model.memory_value(victim) != model.latest(victim)) fail({what, ": memory does not hold the victim"});

        // The named line and the miss
        if (op[0] && ecc.way_of(kept) != -1) fail({what, ": the invalidated line is still in the L2"});
        if (!op[0] && ecc.way_of(kept) != kept_way) fail({what, ": the cleaned line left its way"});
        if (env.memory_at_b.value(kept) != model.latest(kept)) fail({what, ": memory does not hold the named line"});
        if (ecc.way_of(victim) != -1) fail({what, ": the victim is back in the L2"});
        if (ecc.way_of(incoming) != victim_way) fail({what, ": the miss did not install in the victim's way"});
        if (last(7, incoming).rsp_status != CL2_STATUS_OKAY) fail({what, ": the miss was not answered OKAY"});
        evict_all();
      end
      end_watch = 0;
      end_report("by-way operations behind a held victim write of their set");
      env.finish();
    endtask

    // A dirty line of the set leaves the tags for a miss of core 7, and
    // memory holds back the B of its write. A clean or clean and invalidate
    // by way of another line of the set, written once the miss has
    // installed, must end after that B. The victim is then out of the tags
    // with no victim entry left, and the end check must still count it
    // among the lines it compares with memory.
    task test_mnt_installed_victim();
      int hold = arg("hold", 400);
      int rounds = arg("rounds", 16);
      set_latency(4, 30);
      env.knobs.drop_on_shared_pct = 0;
      bring_up();
      env.apb.write(REG_INT_ENABLE, INT_MNT_DONE);
      end_watch = 1;
      for (int round = 0; round < rounds; round++) begin
        bit [2:0] op = round % 2 ? MNT_CLEAN_INV_WAY : MNT_CLEAN_WAY;
        int bank = round % geom.banks;
        int set = (round / geom.banks) % geom.sets;
        line_t victim = fresh_line(bank, set);
        line_t kept = fresh_line(bank, set);
        line_t incoming = fresh_line(bank, set);
        int port = geom.port_of(victim);
        int core = round % 7;
        int victim_way, kept_way, guard = 0;
        int checked = end_victims_checked;
        bit [1:0] status;
        longint answered;
        string what;

        // Dirty victim and a clean line of the set, neither held by an L1
        uncached_line(victim, 1, core);
        uncached_line(kept, 0, core);
        victim_way = find_way(victim);
        kept_way = find_way(kept);
        what = $sformatf("round %0d, %s of way %0d (%h) in bank %0d set %0d, victim %h from way %0d waiting for its B",
                         round, mnt_name(op), kept_way, kept, bank, set, victim, victim_way);
        if (kept_way == victim_way) fail({what, ": both lines in one way"});

        // Core 7 misses into the victim's way and installs
        env.memory_at_b.b_delay[port] = hold;
        env.apb.write(REG_PART_MASK_CORE + 12'(4 * 7), 32'(1) << victim_way);
        load(7, incoming);
        while (ecc.way_of(incoming) != victim_way && guard++ < hold) env.wait_cycles(1);
        if (guard >= hold) fail({what, ": the miss did not install while the B was held"});

        // The victim's own requests must be older than the install margin
        env.wait_cycles(end_install_margin);
        if (ecc.way_of(victim) != -1) fail({what, ": the victim is still in the tags"});
        if (env.memory_at_b.last_b(victim) >= 0) fail({what, ": the victim's B came before the command"});

        mnt_checked(op, kept, kept_way, status, what);
        answered = env.memory_at_b.last_b(victim);
        env.wait_idle();
        env.memory_at_b.b_delay[port] = 0;
        env.apb.write(REG_PART_MASK_CORE + 12'(4 * 7), 0);

        if (status != CL2_STATUS_OKAY) fail($sformatf("%s: OP_STATUS %0d", what, status));
        if (answered < 0 || end_cycle <= answered)
          fail($sformatf("%s: ended at %0d, the victim's B at %0d", what, end_cycle, answered));
        if (end_victims_checked != checked + 1) fail({what, ": the end check did not compare the victim with memory"});
        if (last(7, incoming).rsp_status != CL2_STATUS_OKAY) fail({what, ": the miss was not answered OKAY"});
        evict_all();
      end
      end_watch = 0;
      end_report("by-way operations with a victim of their set out of the tags");
      env.finish();
    endtask

    // ERRORS IN AN ARRAY COPY THE OWNER REPLACES
    // A line held M by one core with a corrected or uncorrectable word in the
    // L2 copy. A load of another core is answered OKAY with the owner's data,
    // and the error found in the array read is logged with its syndrome.
    task test_ecc_owner_log();
      set_latency(4, 30);
      env.knobs.drop_on_shared_pct = 0;
      bring_up();
      need_ecc();
      for (int round = 0; round < 12; round++) begin
        bit double_error = round % 2;
        int owner = round % CL2_NCORE;
        int requester = (owner + 5) % CL2_NCORE;
        line_t la = fresh_line(round % geom.banks, (3 * round + 2) % geom.sets);
        int word = $urandom_range(WORDS - 1);
        int error_word = $urandom_range(WORDS - 1);
        int positions[$];
        int way;
        bit [7:0] syndrome;
        string what;

        positions = '{$urandom_range(63)};
        if (double_error) positions.push_back(64 + $urandom_range(7));
        syndrome = cl2_ecc_injector::syndrome_of(positions);
        what = $sformatf("round %0d line %h word %0d positions %p", round, la, error_word, positions);

        store(owner, la, word);
        env.wait_idle();
        if (env.agents[owner].get_state(la) != MESI_M) fail({what, ": owner not in M"});
        way = find_way(la);
        foreach (positions[i]) ecc.flip(la, way, error_word, positions[i]);
        clear_errors();

        load(requester, la, word);
        env.wait_idle();
        if (last(requester, la).rsp_status != CL2_STATUS_OKAY)
          fail($sformatf("%s: status %0d", what, last(requester, la).rsp_status));
        expect_log(what, double_error ? LOG_ECC_UNCORR : LOG_ECC_CORR, la, syndrome);
        expect_counts(what, !double_error, double_error);
        clear_errors();
        evict_all();
      end
      env.finish();
    endtask

    // MIXED FILL ERRORS
    // A fill that gets SLVERR on one beat and DECERR on the other counts as
    // DECERR: an I/O read of the line gets DECERR on its beats, a core load
    // BUS_ERR, and one fill bus error is logged.
    task test_io_mixed_fill_error();
      bit [1:0] first_codes[2] = '{AXI_SLVERR, AXI_DECERR};
      if (!env.build.has_io) fail("the test needs the I/O-coherent port");
      set_latency(10, 40);
      io_setup();
      bring_up();
      for (int round = 0; round < 8; round++) begin
        bit [1:0] first = first_codes[round % 2];
        bit [1:0] second = (first == AXI_SLVERR) ? AXI_DECERR : AXI_SLVERR;
        bit from_io = (round / 2) % 2;
        line_t la = fresh_line(round % geom.banks, round % geom.sets);
        int answered = env.fill_errors.fills_answered;
        string what = $sformatf("round %0d, %s of %h with beats answered %0d then %0d", round,
                                from_io ? "I/O read" : "core load", la, first, second);
        clear_errors();
        env.fill_errors.codes[la] = {second, first};
        if (from_io) begin
          cl2_io_xfer read = io_burst(0, {la, 6'b0}, 2, 5, AXI_INCR, 6'(round % 8));
          read.check_resp = 0;
          io_run(read);
          foreach (read.resp[n])
            if (read.resp[n] != AXI_DECERR) fail($sformatf("%s: RRESP %0d on beat %0d, DECERR expected", what, read.resp[n], n));
        end else begin
          load(round % CL2_NCORE, la, $urandom_range(WORDS - 1));
          env.wait_idle();
          if (last(round % CL2_NCORE, la).rsp_status != CL2_STATUS_BUS_ERR)
            fail($sformatf("%s: status %0d, BUS_ERR expected", what, last(round % CL2_NCORE, la).rsp_status));
        end
        env.wait_idle();
        if (env.fill_errors.fills_answered != answered + 1) fail({what, ": the fill never got the error codes"});
        expect_log(what, LOG_FILL_BUS, la);
        expect_counts(what, 0, 0, 1);
        clear_errors();
        evict_all();
      end
      env.finish();
    endtask

    // COUNTER HOLES
    // The offsets from 0x400 to 0x7FF that hold no register answer PSLVERR
    // in every build, and every counter offset reads zero without an error
    // in a build without counters
    task test_counter_holes();
      bit [11:0] holes[$] = '{12'h404, 12'h408, 12'h47C, 12'h4E0, 12'h5FC, 12'h668, 12'h6FC, 12'h7FC};
      bit [11:0] offsets[$];
      int banks[$];
      bit [31:0] value;
      env.start();
      env.wait_credits();
      foreach (holes[i]) begin
        env.apb.read(holes[i], value, 1);
        env.apb.write(holes[i], 32'hFFFF_FFFF, 1);
      end
      perf_offsets(offsets, banks);
      foreach (offsets[i]) begin
        env.apb.read(offsets[i], value);
        env.apb.read(offsets[i] + 4, value);
        if (!env.build.has_counters && value != 0) fail($sformatf("counter %h reads %h without counters", offsets[i], value));
      end
      env.finish(0);
    endtask

    // A flush whose writes of two lines are answered SLVERR and DECERR, held
    // back by memory: FLUSH_ERR, both errors counted, the end after both B
    task test_flush_write_error();
      bit [1:0] codes[2] = '{AXI_SLVERR, AXI_DECERR};
      line_t failing[$];
      bit [31:0] value;
      cl2_err_regs regs;
      set_latency(4, 30);
      env.knobs.drop_on_shared_pct = 0;
      bring_up();
      env.apb.write(REG_INT_ENABLE, INT_FLUSH_DONE);
      for (int i = 0; i < 16; i++) begin
        line_t la = fresh_line(i % geom.banks, i % geom.sets);
        uncached_line(la, 1, i % CL2_NCORE);
        if (i < 2) begin
          failing.push_back(la);
          env.memory_at_b.forced_resp[la] = codes[i];
        end
      end
      foreach (env.mems[p]) env.memory_at_b.b_delay[p] = 80;
      clear_errors();
      flush_watch = 1;
      flush_started = 0;
      flush_checked = 0;
      env.apb.write(REG_FLUSH_CTRL, 32'h1);
      do env.apb.read(REG_MNT_STATUS, value); while (value[1]);
      if (!flush_checked) fail("irq did not rise at the end of the flush");
      if (!value[6]) fail($sformatf("MNT_STATUS %h, FLUSH_ERR not set after two failed writes", value));
      foreach (failing[i]) begin
        longint answered = env.memory_at_b.last_b(failing[i]);
        if (answered < 0 || env.memory_at_b.forced_resp.exists(failing[i]))
          fail($sformatf("no error B for the write of %h", failing[i]));
        if (end_cycle <= answered) fail($sformatf("flush ended at %0d, error B of %h at %0d", end_cycle, failing[i], answered));
      end
      read_errors(regs);
      if (regs.bus != 2) fail($sformatf("CNT_BUS_ERR %0d after two failed writes", regs.bus));
      if (!regs.status[3] || !regs.status[6]) fail($sformatf("INT_STATUS %h", regs.status));
      if (regs.info[3:1] != LOG_WB_BUS) fail($sformatf("ERR_INFO %h, writeback bus error expected", regs.info));
      flush_watch = 0;
      foreach (env.mems[p]) env.memory_at_b.b_delay[p] = 0;
      env.apb.write(REG_INT_STATUS, INT_FLUSH_DONE);
      clear_errors();

      // A flush with nothing failing clears FLUSH_ERR
      uncached_line(fresh_line(0, 0), 1, 0);
      run_flush("flush after the failed one");
      end_report("flush write errors");
      env.finish();
    endtask
