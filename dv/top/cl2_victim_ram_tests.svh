    // VICTIM RAM ERRORS
    cl2_top_tests_pkg::cl2_victim_ram victim_ram;

    // Victim entries of a bank whose copy holds the line in the data
    // array's layout, as {copy, entry}
    function void victim_rows_of(line_t la, ref int found[$]);
      line_data_t data = model.latest(la);
      found.delete();
      for (int copy = 0; copy < 2; copy++)
        for (int entry = 0; entry < 8; entry++) begin
          bit [ECC_ROW_W-1:0] value = victim_ram.row(geom.bank_of(la), copy, entry);
          bit codeword = 1;
          for (int w = 0; w < WORDS; w++)
            if (secded_ref_pkg::check_of(value[64*w+:64]) != value[CL2_LINE_W+8*w+:8]) codeword = 0;
          if (value[CL2_LINE_W-1:0] == data && codeword) found.push_back(copy * 8 + entry);
        end
    endfunction

    // Evicts a line by a miss of core that may allocate only the line's way,
    // and returns once the miss has been answered, without waiting for
    // memory writes
    task automatic push_out(line_t la, int core);
      int way = find_way(la);
      line_t other = fresh_line(geom.bank_of(la), geom.set_of(la));
      longint start = env.cycle;
      env.apb.write(REG_PART_MASK_CORE + 12'(4 * core), 32'(1) << way);
      load(core, other);
      do begin
        env.wait_cycles(1);
        if (env.cycle - start > 2000) fail($sformatf("miss evicting %h not answered in 2000 cycles", la));
      end while (!env.agents[core].idle());
      env.apb.write(REG_PART_MASK_CORE + 12'(4 * core), 0);
    endtask

    // A dirty line's victim copy gets a double-bit error in one word between
    // its capture and its memory write. W is held at the memory port while
    // three other dirty lines of the bank are evicted first, so the
    // writeback engine, which reads at most two lines ahead of W, cannot
    // have read the line before the flip. The write must carry the word as
    // read and log one uncorrectable error with the line's address.
    task test_ecc_victim_ram();
      set_latency(4, 30);
      bring_up();
      need_ecc();
      if (victim_ram == null) fail("no back door to the victim RAMs");
      for (int round = 0; round < 8; round++) begin
        int bank = round % geom.banks;
        int port = geom.port_of(geom.line_of(bank, 0, 0));
        int core = round % CL2_NCORE;
        line_t target = fresh_line(bank, (round + 1) % geom.sets);
        line_t fillers[3];
        int word = $urandom_range(WORDS - 1);
        int positions[$];
        int rows[$];
        int prior, writes;
        bit [ECC_ROW_W-1:0] flipped;
        line_data_t as_read;
        bit [7:0] syndrome;
        string what;

        // Two data bits, a data and a check bit, or two check bits
        case (round % 3)
          0: begin
            positions.push_back($urandom_range(62));
            positions.push_back($urandom_range(63, positions[0] + 1));
          end
          1: begin
            positions.push_back($urandom_range(63));
            positions.push_back(64 + $urandom_range(7));
          end
          default: begin
            positions.push_back(64 + $urandom_range(6));
            positions.push_back($urandom_range(71, positions[0] + 1));
          end
        endcase
        syndrome = cl2_ecc_injector::syndrome_of(positions);
        what = $sformatf("round %0d line %h bank %0d word %0d positions %p", round, target, bank, word, positions);

        // Dirty lines in the L2 that no L1 holds
        foreach (fillers[i]) begin
          fillers[i] = fresh_line(bank, (round + 2 + i) % geom.sets);
          uncached_line(fillers[i], 1, (core + 1 + i) % CL2_NCORE);
        end
        uncached_line(target, 1, core);
        clear_errors();
        prior = memory_writes();

        // Evictions with W held
        env.mems[port].w_ready_pct = 0;
        foreach (fillers[i]) push_out(fillers[i], (core + 4 + i) % CL2_NCORE);
        push_out(target, (core + 7) % CL2_NCORE);
        env.wait_cycles(20);
        if (memory_writes() != prior) fail({what, ": a memory write finished with W held"});
        victim_rows_of(target, rows);
        if (rows.size() == 0) begin
          env.mems[port].w_ready_pct = 100;
          fail({what, ": no victim entry holds the line"});
        end

        // Flip the word in every copy that holds the line
        foreach (rows[i])
          foreach (positions[j])
            victim_ram.flip(bank, rows[i] / 8, rows[i] % 8, cl2_ecc_injector::bit_index(word, positions[j]));
        flipped = victim_ram.row(bank, rows[0] / 8, rows[0] % 8);
        as_read = flipped[CL2_LINE_W-1:0];
        $display("[%0d] VICTIM_RAM %s: flipped in %0d copies (first copy %0d entry %0d)", env.cycle, what, rows.size(),
                 rows[0] / 8, rows[0] % 8);
        model.line(target).latest = as_read;
        model.ecc_bad[target] = 1;
        env.mems[port].w_ready_pct = 100;
        env.wait_idle();

        // Memory write as read, one uncorrectable event for the line
        writes = memory_writes() - prior;
        if (writes != 4) fail($sformatf("%s: %0d memory writes for four dirty victims", what, writes));
        if (model.memory[target] != as_read) fail({what, ": memory does not hold the line as read"});
        expect_log(what, LOG_ECC_UNCORR, target, syndrome);
        expect_counts(what, 0, 1);
        model.ecc_bad.delete(target);

        // The line comes back from memory with what was written
        load(core, target, word);
        env.wait_idle();
        if (last(core, target).rsp_status != CL2_STATUS_OKAY) fail({what, ": read after the eviction"});
        evict_all();
      end
      env.finish();
    endtask

    // Waits until a core has answers for everything it asked, while memory
    // writes may still be held
    task automatic wait_core(int core, string what);
      longint start = env.cycle;
      do begin
        env.wait_cycles(1);
        if (env.cycle - start > 2000) fail({what, ": core not answered in 2000 cycles"});
      end while (!env.agents[core].idle());
    endtask

    // A miss takes a dirty victim entry whose write is held at AW after two
    // code positions of one word were flipped in the victim RAMs. The miss
    // (a ReadShared, or an AMO in every fourth round) is answered ECC_ERR,
    // the victim RAM read is logged with the word's syndrome, and the line
    // is installed with the word as read and its fresh check bits with bits
    // 0 and 1 inverted. A later read is answered ECC_ERR and logged with
    // syndrome 03h, and the eviction writes the word to memory as read and
    // logs the error again.
    task test_ecc_victim_take();
      set_latency(4, 30);
      bring_up();
      need_ecc();
      if (victim_ram == null) fail("no back door to the victim RAMs");
      for (int round = 0; round < 8; round++) begin
        int bank = round % geom.banks;
        int port = geom.port_of(geom.line_of(bank, 0, 0));
        int core = round % CL2_NCORE;
        int reader = (core + 2) % CL2_NCORE;
        line_t target = fresh_line(bank, (round + 1) % geom.sets);
        line_t fillers[3];
        int word = $urandom_range(WORDS - 1);
        int positions[$];
        int rows[$];
        int way, prior, writes;
        longint fills_before;
        bit [ECC_ROW_W-1:0] flipped;
        bit [ECC_ROW_W-1:0] stored;
        line_data_t as_read;
        bit [7:0] syndrome;
        bit use_amo = env.build.has_atomics && (round % 4 == 3);
        string requester = "ReadShared";
        cl2_amo_call call;
        string what;

        // Two data bits, a data and a check bit, or two check bits
        case (round % 3)
          0: begin
            positions.push_back($urandom_range(62));
            positions.push_back($urandom_range(63, positions[0] + 1));
          end
          1: begin
            positions.push_back($urandom_range(63));
            positions.push_back(64 + $urandom_range(7));
          end
          default: begin
            positions.push_back(64 + $urandom_range(6));
            positions.push_back($urandom_range(71, positions[0] + 1));
          end
        endcase
        syndrome = cl2_ecc_injector::syndrome_of(positions);
        if (use_amo) requester = "AMO";
        what = $sformatf("take round %0d %s line %h bank %0d word %0d positions %p", round, requester, target, bank, word,
                         positions);

        // Dirty victims of the bank evicted with AW held at memory. The
        // master queues two AWs, so the third filler's write holds the
        // writeback engine and the target's write has not started.
        foreach (fillers[i]) begin
          fillers[i] = fresh_line(bank, (round + 2 + i) % geom.sets);
          uncached_line(fillers[i], 1, (core + 1 + i) % CL2_NCORE);
        end
        uncached_line(target, 1, core);
        clear_errors();
        prior = memory_writes();
        env.mems[port].aw_ready_pct = 0;
        foreach (fillers[i]) push_out(fillers[i], (core + 4 + i) % CL2_NCORE);
        push_out(target, (core + 7) % CL2_NCORE);
        env.wait_cycles(20);
        victim_rows_of(target, rows);
        if (rows.size() == 0) begin
          env.mems[port].aw_ready_pct = 100;
          fail({what, ": no victim entry holds the line"});
        end
        foreach (rows[i])
          foreach (positions[j])
            victim_ram.flip(bank, rows[i] / 8, rows[i] % 8, cl2_ecc_injector::bit_index(word, positions[j]));
        flipped = victim_ram.row(bank, rows[0] / 8, rows[0] % 8);
        as_read = flipped[CL2_LINE_W-1:0];
        model.line(target).latest = as_read;
        model.ecc_bad[target] = 1;

        // The miss takes the entry's data and is answered ECC_ERR
        fills_before = fills();
        if (use_amo) amo(reader, target, CL2_AMO_ADD, 1, word * 8, random_operand(round), call);
        else load(reader, target, word);
        wait_core(reader, what);
        if (fills() != fills_before) fail({what, ": the miss read memory"});
        if (use_amo) expect_call(call, CL2_STATUS_ECC_ERR, what);
        else if (last(reader, target).rsp_status != CL2_STATUS_ECC_ERR)
          fail($sformatf("%s: miss answered status %0d", what, last(reader, target).rsp_status));
        if (env.agents[reader].get_state(target) != MESI_I) fail({what, ": line installed after ECC_ERR"});
        expect_log(what, LOG_ECC_UNCORR, target, syndrome);
        expect_counts(what, 0, 2);

        // The array holds the word as read with poisoned check bits
        way = find_way(target);
        stored = ecc.snapshot(target, way);
        if (stored[CL2_LINE_W-1:0] != as_read) fail({what, ": array data differs from the victim RAM read"});
        for (int w = 0; w < WORDS; w++) begin
          bit [7:0] expected = secded_ref_pkg::check_of(as_read[64*w+:64]) ^ (w == word ? 8'h03 : 8'h00);
          if (stored[CL2_LINE_W+8*w+:8] != expected)
            fail($sformatf("%s: word %0d check bits %h, expected %h", what, w, stored[CL2_LINE_W+8*w+:8], expected));
        end
        env.mems[port].aw_ready_pct = 100;
        env.wait_idle();
        writes = memory_writes() - prior;
        if (writes != 3) fail($sformatf("%s: %0d memory writes, only the fillers' three expected", what, writes));

        // A later read still finds the word uncorrectable
        clear_errors();
        load((reader + 1) % CL2_NCORE, target, word);
        env.wait_idle();
        if (last((reader + 1) % CL2_NCORE, target).rsp_status != CL2_STATUS_ECC_ERR)
          fail({what, ": later read not ECC_ERR"});
        expect_log({what, " later read"}, LOG_ECC_UNCORR, target, 8'h03);
        expect_counts({what, " later read"}, 0, 1);

        // The eviction writes the word as read and logs it
        evict_from_l2(target, writes);
        if (writes != 1) fail($sformatf("%s: %0d memory writes on eviction", what, writes));
        if (model.memory[target] != as_read) fail({what, ": memory does not hold the line as read"});
        expect_counts({what, " eviction"}, 0, 2);
        model.ecc_bad.delete(target);
        load(core, target, word);
        env.wait_idle();
        if (last(core, target).rsp_status != CL2_STATUS_OKAY) fail({what, ": read after the eviction"});
        $display("[%0d] VICTIM_TAKE %s: victim RAM syndrome %h, array syndrome 03", env.cycle, what, syndrome);
        evict_all();
      end
      env.finish();
    endtask

    // One code position of a dirty victim entry's word is flipped in the
    // victim RAMs while its write is held. Even rounds let the memory write
    // read the entry, odd rounds have a miss take its data. Both log one
    // corrected error with the position's syndrome and use the corrected
    // line, so memory and the array get the line as it was stored, with
    // fresh check bits.
    task test_ecc_victim_ram_single();
      set_latency(4, 30);
      bring_up();
      need_ecc();
      if (victim_ram == null) fail("no back door to the victim RAMs");
      for (int round = 0; round < 8; round++) begin
        int bank = round % geom.banks;
        int port = geom.port_of(geom.line_of(bank, 0, 0));
        int core = round % CL2_NCORE;
        int reader = (core + 2) % CL2_NCORE;
        bit take = round % 2;
        line_t target = fresh_line(bank, (round + 1) % geom.sets);
        line_t fillers[3];
        int word = $urandom_range(WORDS - 1);
        int position = random_position(round / 2);
        bit [7:0] syndrome = cl2_ecc_injector::syndrome_of('{position});
        int rows[$];
        int way, prior, writes;
        longint fills_before;
        line_data_t stored_line;
        string path = "write";
        string what;

        if (take) path = "take";
        what = $sformatf("single round %0d %s line %h bank %0d word %0d position %0d", round, path, target, bank, word,
                         position);

        // Dirty victims of the bank evicted with AW held, as for the take
        foreach (fillers[i]) begin
          fillers[i] = fresh_line(bank, (round + 2 + i) % geom.sets);
          uncached_line(fillers[i], 1, (core + 1 + i) % CL2_NCORE);
        end
        uncached_line(target, 1, core);
        stored_line = model.latest(target);
        clear_errors();
        prior = memory_writes();
        env.mems[port].aw_ready_pct = 0;
        foreach (fillers[i]) push_out(fillers[i], (core + 4 + i) % CL2_NCORE);
        push_out(target, (core + 7) % CL2_NCORE);
        env.wait_cycles(20);
        victim_rows_of(target, rows);
        if (rows.size() == 0) begin
          env.mems[port].aw_ready_pct = 100;
          fail({what, ": no victim entry holds the line"});
        end
        foreach (rows[i]) victim_ram.flip(bank, rows[i] / 8, rows[i] % 8, cl2_ecc_injector::bit_index(word, position));

        if (take) begin
          // The miss takes the corrected line and is answered OKAY
          fills_before = fills();
          load(reader, target, word);
          wait_core(reader, what);
          if (fills() != fills_before) fail({what, ": the miss read memory"});
          if (last(reader, target).rsp_status != CL2_STATUS_OKAY)
            fail($sformatf("%s: miss answered status %0d", what, last(reader, target).rsp_status));
          expect_log(what, LOG_ECC_CORR, target, syndrome);
          expect_counts(what, 1, 0);
          way = find_way(target);
          if (ecc.stored_data(target, way) != stored_line) fail({what, ": array data is not the corrected line"});
          for (int w = 0; w < WORDS; w++)
            if (ecc.stored_syndrome(target, way, w) != 0)
              fail($sformatf("%s: word %0d not installed with fresh check bits", what, w));
          env.mems[port].aw_ready_pct = 100;
          env.wait_idle();
          writes = memory_writes() - prior;
          if (writes != 3) fail($sformatf("%s: %0d memory writes, only the fillers' three expected", what, writes));

          // A later read and the eviction find nothing more
          clear_errors();
          load((reader + 1) % CL2_NCORE, target, word);
          env.wait_idle();
          if (last((reader + 1) % CL2_NCORE, target).rsp_status != CL2_STATUS_OKAY)
            fail({what, ": later read not OKAY"});
          evict_from_l2(target, writes);
          if (writes != 1) fail($sformatf("%s: %0d memory writes on eviction", what, writes));
          expect_no_log({what, " later read and eviction"});
        end else begin
          // The memory write carries the corrected line
          env.mems[port].aw_ready_pct = 100;
          env.wait_idle();
          writes = memory_writes() - prior;
          if (writes != 4) fail($sformatf("%s: %0d memory writes for four dirty victims", what, writes));
          expect_log(what, LOG_ECC_CORR, target, syndrome);
          expect_counts(what, 1, 0);
        end
        if (model.memory[target] != stored_line) fail({what, ": memory does not hold the corrected line"});
        load(core, target, word);
        env.wait_idle();
        if (last(core, target).rsp_status != CL2_STATUS_OKAY) fail({what, ": read after the eviction"});
        $display("[%0d] VICTIM_RAM_SINGLE %s: syndrome %h", env.cycle, what, syndrome);
        evict_all();
      end
      env.finish();
    endtask

    // A clean and invalidate by address of a dirty line while the bank's
    // writes are held at AW, with two code positions of one word flipped in
    // the victim entry it made. The memory write carries the word as read,
    // the victim RAM read is logged, and the operation ends with ECC_ERR.
    task test_ecc_victim_ram_mnt();
      set_latency(4, 30);
      bring_up();
      need_ecc();
      if (victim_ram == null) fail("no back door to the victim RAMs");
      for (int round = 0; round < 4; round++) begin
        int bank = round % geom.banks;
        int port = geom.port_of(geom.line_of(bank, 0, 0));
        int core = round % CL2_NCORE;
        line_t target = fresh_line(bank, (round + 1) % geom.sets);
        line_t fillers[3];
        int word = $urandom_range(WORDS - 1);
        int positions[$];
        int rows[$];
        int prior, writes;
        bit [1:0] status;
        bit [ECC_ROW_W-1:0] flipped;
        line_data_t as_read;
        bit [7:0] syndrome;
        string what;

        positions.push_back($urandom_range(63));
        positions.push_back($urandom_range(71, positions[0] + 1));
        syndrome = cl2_ecc_injector::syndrome_of(positions);
        what = $sformatf("maintenance round %0d line %h bank %0d word %0d positions %p", round, target, bank, word,
                         positions);

        foreach (fillers[i]) begin
          fillers[i] = fresh_line(bank, (round + 2 + i) % geom.sets);
          uncached_line(fillers[i], 1, (core + 1 + i) % CL2_NCORE);
        end
        uncached_line(target, 1, core);
        clear_errors();
        prior = memory_writes();
        env.mems[port].aw_ready_pct = 0;
        foreach (fillers[i]) push_out(fillers[i], (core + 4 + i) % CL2_NCORE);
        mnt_command(MNT_CLEAN_INV_ADDR, target);
        env.wait_cycles(40);
        victim_rows_of(target, rows);
        if (rows.size() == 0) begin
          env.mems[port].aw_ready_pct = 100;
          fail({what, ": no victim entry holds the line"});
        end
        foreach (rows[i])
          foreach (positions[j])
            victim_ram.flip(bank, rows[i] / 8, rows[i] % 8, cl2_ecc_injector::bit_index(word, positions[j]));
        flipped = victim_ram.row(bank, rows[0] / 8, rows[0] % 8);
        as_read = flipped[CL2_LINE_W-1:0];
        model.line(target).latest = as_read;
        model.ecc_bad[target] = 1;
        env.mems[port].aw_ready_pct = 100;
        mnt_wait(status, what);
        env.wait_idle();

        if (status != CL2_STATUS_ECC_ERR) fail($sformatf("%s: OP_STATUS %0d, ECC_ERR expected", what, status));
        writes = memory_writes() - prior;
        if (writes != 4) fail($sformatf("%s: %0d memory writes for four dirty lines", what, writes));
        if (model.memory[target] != as_read) fail({what, ": memory does not hold the line as read"});
        if (ecc.way_of(target) != -1) fail({what, ": line still in the L2"});
        expect_log(what, LOG_ECC_UNCORR, target, syndrome);
        expect_counts(what, 0, 1);
        model.ecc_bad.delete(target);
        load(core, target, word);
        env.wait_idle();
        if (last(core, target).rsp_status != CL2_STATUS_OKAY) fail({what, ": read after the operation"});
        $display("[%0d] VICTIM_RAM_MNT %s: syndrome %h", env.cycle, what, syndrome);
        evict_all();
      end
      env.finish();
    endtask
