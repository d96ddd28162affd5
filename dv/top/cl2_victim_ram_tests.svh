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
