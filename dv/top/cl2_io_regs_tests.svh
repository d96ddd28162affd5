    // REGISTER MAP AFTER RESET
    function bit [31:0] build_word();
      return 32'(geom.banks) | 32'($clog2(geom.sets)) << 4 | 32'(env.build.has_prefetch) << 8 |
          32'(env.build.has_atomics) << 9 | 32'(env.build.has_io) << 10 | 32'(env.build.has_ecc) << 11 |
          32'(env.build.has_counters) << 12;
    endfunction

    // Every register outside the counter window with its value after reset
    // and INIT_DONE
    function void reset_table(output bit [11:0] offsets[$], output bit [31:0] values[$]);
      bit prefetch = env.build.has_prefetch;
      offsets = '{REG_ID, REG_VERSION, REG_BUILD, REG_STATUS, REG_INT_STATUS, REG_INT_ENABLE, REG_PART_MASK_IO,
                  REG_ERR_INFO, REG_ERR_ADDR_LO, REG_ERR_ADDR_HI, REG_ERR_CLEAR, REG_CNT_ECC_CORR, REG_CNT_ECC_UNCORR,
                  REG_CNT_BUS_ERR, REG_CNT_PROTO_ERR, REG_ERR_OVERFLOW, REG_SCRUB_INTERVAL, REG_SCRUB_PASSES,
                  REG_MNT_CMD, REG_MNT_STATUS, REG_MNT_ADDR_LO, REG_MNT_ADDR_HI, REG_MNT_ROW, REG_FLUSH_CTRL,
                  REG_FLUSH_PROGRESS, REG_PF_THRESHOLD};
      values = '{32'h434C_3200, 32'h0001_0000, build_word(), 32'h1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0,
                 0, 0, 0, 0, prefetch ? 32'd24 : 0};
      for (int i = 0; i < CL2_NCORE; i++) begin
        offsets.push_back(REG_PART_MASK_CORE + 12'(4 * i));
        values.push_back(0);
        offsets.push_back(REG_PF_CTRL + 12'(4 * i));
        values.push_back(prefetch ? 32'h110 : 0);
      end
    endfunction

    task automatic expect_reset_values(string what);
      bit [11:0] offsets[$];
      bit [31:0] values[$];
      bit [11:0] counters[$];
      int banks[$];
      reset_table(offsets, values);
      foreach (offsets[i]) expect_reg(offsets[i], values[i], what);
      expect_reg(REG_PERF_CTRL, 0, what);
      perf_offsets(counters, banks);
      foreach (counters[i]) begin
        expect_reg(counters[i], 0, what);
        expect_reg(counters[i] + 12'h4, 0, what);
      end
    endtask

    // A failed fill of a fresh line of the bank, answered BUS_ERR to the core
    task automatic fill_error_event(int bank, int core, output line_t la);
      la = fresh_line(bank, $urandom_range(geom.sets - 1));
      env.mems[geom.port_of(la)].fill_error_pct = 100;
      load(core, la);
      env.wait_idle();
      env.mems[geom.port_of(la)].fill_error_pct = 0;
      if (last(core, la).rsp_status != CL2_STATUS_BUS_ERR)
        fail($sformatf("load of %h with a failed fill answered %0d", la, last(core, la).rsp_status));
    endtask

    // A clean and invalidate of a line the L2 does not hold, which ends
    // with OKAY. INT_STATUS is left as the operation set it.
    task automatic empty_mnt_op();
      bit [31:0] value;
      longint start = env.cycle;
      mnt_command(MNT_CLEAN_INV_ADDR, fresh_line(0, 0));
      do begin
        env.apb.read(REG_MNT_STATUS, value);
        if (env.cycle - start > 2000) fail("clean and invalidate of an absent line never ended");
      end while (value[0]);
      if (value[5:4] != 0) fail($sformatf("clean and invalidate of an absent line ended with MNT_STATUS %h", value));
    endtask

    task automatic flush_quiet();
      bit [31:0] value;
      longint start = env.cycle;
      env.apb.write(REG_FLUSH_CTRL, 1);
      do begin
        env.apb.read(REG_MNT_STATUS, value);
        if (env.cycle - start > 100000) fail("flush never ended");
      end while (value[1]);
    endtask

    // Writable registers are given other values, error events, a
    // maintenance operation and a flush set the read-only ones, and a reset
    // must bring back the values of the register table. Read-only and
    // unmapped offsets are then written and read.
    task test_regs_reset();
      bit counters = env.build.has_counters;
      bit prefetch = env.build.has_prefetch;
      bit ecc_on = env.build.has_ecc;
      bit [31:0] set_mask = 32'((geom.sets - 1) << 4);
      bit [31:0] bank_mask = 32'((geom.banks - 1) << 24);
      bit [11:0] read_only[$] = '{REG_ID, REG_VERSION, REG_BUILD, REG_STATUS, REG_ERR_INFO, REG_ERR_ADDR_LO,
                                   REG_ERR_ADDR_HI, REG_MNT_STATUS, REG_FLUSH_PROGRESS};
      bit [11:0] unmapped[$] = '{12'h018, 12'h01C, 12'h044, 12'h07C, 12'h0A4, 12'h0BC, 12'h0C8, 12'h0FC, 12'h114,
                                  12'h11C, 12'h128, 12'h1FC, 12'h224, 12'h3FC, 12'h800, 12'h804, 12'hC00, 12'hFFC};
      bit [11:0] counters_at[$];
      int counter_banks[$];
      bit [31:0] value;
      line_t failed;
      line_t pool[$];
      set_latency(4, 30);
      bring_up();
      env.apb.write(REG_INT_ENABLE, 0);
      expect_reset_values("after the first reset");

      // Events for the read-only registers
      fill_error_event(geom.banks - 1, 3, failed);
      empty_mnt_op();
      flush_quiet();
      expect_reg(REG_FLUSH_PROGRESS, geom.banks * geom.sets, "FLUSH_PROGRESS after a flush");
      expect_reg(REG_INT_STATUS, 32'h64, "INT_STATUS after a fill error, an operation and a flush");
      expect_reg(REG_ERR_INFO, 32'(LOG_FILL_BUS) << 1 | 32'h1 | 32'(geom.bank_of(failed)) << 16,
                 "ERR_INFO after a fill error");
      expect_reg(REG_ERR_ADDR_LO, {failed[25:0], 6'b0}, "ERR_ADDR_LO after a fill error");
      expect_reg(REG_ERR_ADDR_HI, {20'h0, failed[37:26]}, "ERR_ADDR_HI after a fill error");

      // Writable registers away from their reset values
      env.apb.write(REG_INT_ENABLE, 32'hFFFF_FFFF);
      expect_reg(REG_INT_ENABLE, 32'h7F, "INT_ENABLE written with all ones");
      for (int i = 0; i < CL2_NCORE; i++) begin
        bit [15:0] ways = 16'h8001 << i;
        env.apb.write(REG_PART_MASK_CORE + 12'(4 * i), {16'hFFFF, ways});
        expect_reg(REG_PART_MASK_CORE + 12'(4 * i), {16'h0, ways}, "PART_MASK_CORE written");
        env.apb.write(REG_PF_CTRL + 12'(4 * i), 32'hFFFF_F000 | 32'h0000_0A51);
        expect_reg(REG_PF_CTRL + 12'(4 * i), prefetch ? 32'hA51 : 0, "PF_CTRL written");
      end
      env.apb.write(REG_PART_MASK_IO, 32'hABCD_F0F0);
      expect_reg(REG_PART_MASK_IO, 32'h0000_F0F0, "PART_MASK_IO written");
      env.apb.write(REG_PF_THRESHOLD, 32'hFFFF_FFC7);
      expect_reg(REG_PF_THRESHOLD, prefetch ? 32'd7 : 0, "PF_THRESHOLD written");
      env.apb.write(REG_SCRUB_INTERVAL, 32'hFFFF_FFFF);
      expect_reg(REG_SCRUB_INTERVAL, ecc_on ? 32'h00FF_FFFF : 0, "SCRUB_INTERVAL written with all ones");
      env.apb.write(REG_SCRUB_PASSES, 32'hA5A5_0001);
      expect_reg(REG_SCRUB_PASSES, ecc_on ? 32'hA5A5_0001 : 0, "SCRUB_PASSES written");
      env.apb.write(REG_CNT_ECC_CORR, 32'h1111_1111);
      env.apb.write(REG_CNT_ECC_UNCORR, 32'h2222_2222);
      env.apb.write(REG_CNT_BUS_ERR, 32'h3333_3333);
      env.apb.write(REG_CNT_PROTO_ERR, 32'h4444_4444);
      env.apb.write(REG_ERR_OVERFLOW, 32'h5555_5555);
      expect_reg(REG_CNT_ECC_CORR, 32'h1111_1111, "CNT_ECC_CORR written");
      expect_reg(REG_CNT_ECC_UNCORR, 32'h2222_2222, "CNT_ECC_UNCORR written");
      expect_reg(REG_CNT_BUS_ERR, 32'h3333_3333, "CNT_BUS_ERR written");
      expect_reg(REG_CNT_PROTO_ERR, 32'h4444_4444, "CNT_PROTO_ERR written");
      expect_reg(REG_ERR_OVERFLOW, 32'h5555_5555, "ERR_OVERFLOW written");
      env.apb.write(REG_MNT_ADDR_LO, 32'hFFFF_FFFF);
      env.apb.write(REG_MNT_ADDR_HI, 32'hFFFF_FFFF);
      env.apb.write(REG_MNT_ROW, 32'hFFFF_FFFF);
      expect_reg(REG_MNT_ROW, 32'hF | set_mask | bank_mask, "MNT_ROW written with all ones");
      env.apb.write(REG_PERF_CTRL, 32'h1);
      perf_offsets(counters_at, counter_banks);
      foreach (counters_at[i])
        if (counter_banks[i] < geom.banks) begin
          env.apb.write(counters_at[i], 32'hC0DE_0000 | 32'(i));
          env.apb.write(counters_at[i] + 12'h4, 32'h0000_BEEF);
          expect_reg(counters_at[i], counters ? 32'hC0DE_0000 | 32'(i) : 0, "performance counter written");
        end
      if (!env.sys.irq) fail("irq low with INT_STATUS and INT_ENABLE set");

      // Reset, then the table again
      env.reset_block(4);
      env.wait_cycles(1);
      if (env.sys.irq) fail("irq high after reset");
      env.wait_credits();
      expect_reset_values("after a reset of a written block");
      if (env.sys.irq) fail("irq high after reset");

      // Read-only offsets keep their value and answer PSLVERR to a write
      foreach (read_only[i]) begin
        bit [31:0] previous;
        env.apb.read(read_only[i], previous);
        env.apb.write(read_only[i], ~previous, 1);
        expect_reg(read_only[i], previous, "read-only register after a write");
      end
      foreach (unmapped[i]) begin
        env.apb.read(unmapped[i], value, 1);
        env.apb.write(unmapped[i], 32'hFFFF_FFFF, 1);
      end
      foreach (read_only[i]) begin
        bit [11:0] offsets[$];
        bit [31:0] values[$];
        reset_table(offsets, values);
        foreach (offsets[k]) if (offsets[k] == read_only[i]) expect_reg(offsets[k], values[k], "after unmapped writes");
      end

      // PADDR bits 1:0 are ignored
      expect_reg(REG_ID | 12'h3, 32'h434C_3200, "ID read at offset 3");
      env.apb.write(REG_PART_MASK_IO | 12'h2, 32'h0000_00F3);
      expect_reg(REG_PART_MASK_IO, 32'h0000_00F3, "PART_MASK_IO written at offset 0x042");
      env.apb.write(REG_PART_MASK_IO, 0);

      env.apb.write(REG_INT_ENABLE, 32'h1F);
      env.make_pool(pool, 32, geom.sets, geom.banks);
      env.random_traffic(pool, 60);
      env.wait_idle();
      env.finish();
    endtask

    // ERROR LOG AND INTERRUPT
    // One event of a kind in the bank, through a core: a failed fill, or a
    // load of a line with one or two bits flipped in the word given
    task automatic error_event(bit [2:0] kind, int bank, int core, output line_t la, input int word = 0);
      if (kind == LOG_FILL_BUS) begin
        fill_error_event(bank, core, la);
        return;
      end
      la = fresh_line(bank, $urandom_range(geom.sets - 1));
      uncached_line(la, 0, (core + 1) % CL2_NCORE);
      begin
        int way = find_way(la);
        ecc.flip(la, way, word, 3);
        if (kind == LOG_ECC_UNCORR) begin
          ecc.flip(la, way, word, 50);
          model.ecc_bad[la] = 1;
        end
      end
      load(core, la, word);
      env.wait_idle();
    endtask

    // A line loaded with an uncorrectable word leaves the L2 unchanged, so
    // that later reads of it see no error
    task automatic drop_bad_line(line_t la);
      int writes;
      evict_from_l2(la, writes);
      model.ecc_bad.delete(la);
    endtask

    task automatic expect_irq(bit level, string what);
      if (env.sys.irq != level) fail($sformatf("%s: irq %0d, %0d expected", what, env.sys.irq, level));
    endtask

    // The write of INT_ENABLE or INT_STATUS ends its access phase at the
    // edge before the driver returns, and irq must follow one cycle later
    task automatic irq_write(bit [11:0] at, bit [31:0] data, bit [3:0] strobe, bit first, bit second, string what);
      env.apb.write(at, data, 0, strobe);
      expect_irq(first, {what, ", in the cycle after the write"});
      env.wait_cycles(1);
      expect_irq(second, {what, ", two cycles after the write"});
    endtask

    task automatic expect_sum(string what, int logged);
      cl2_err_regs regs;
      bit [31:0] overflow;
      read_errors(regs);
      env.apb.read(REG_ERR_OVERFLOW, overflow);
      if (longint'(regs.corrected) + regs.uncorrectable + regs.bus + regs.protocol != longint'(logged) + overflow)
        fail($sformatf("%s: counters %0d %0d %0d %0d against %0d logged and ERR_OVERFLOW %0d", what, regs.corrected,
                       regs.uncorrectable, regs.bus, regs.protocol, logged, overflow));
    endtask

    task test_errlog_irq();
      line_t first, second, third, extra;
      bit [31:0] value;
      cl2_err_regs regs;
      need_ecc();
      set_latency(4, 30);
      bring_up();
      env.apb.write(REG_INT_ENABLE, 0);
      clear_errors();
      env.apb.write(REG_ERR_OVERFLOW, 0);

      // A masked event sets its status bit and leaves irq low
      error_event(LOG_ECC_CORR, 1 % geom.banks, 0, first, 2);
      expect_reg(REG_INT_STATUS, 32'h1, "INT_STATUS after a corrected error");
      expect_irq(0, "corrected error with INT_ENABLE 0");
      expect_log("first event", LOG_ECC_CORR, first, cl2_ecc_injector::syndrome_of('{3}));
      irq_write(REG_INT_ENABLE, 32'h7E, 4'hF, 0, 0, "INT_ENABLE without the corrected bit");
      irq_write(REG_INT_ENABLE, 32'h01, 4'hF, 0, 1, "INT_ENABLE with the corrected bit");
      irq_write(REG_INT_ENABLE, 32'h00, 4'h0, 1, 1, "INT_ENABLE written with no strobe");
      irq_write(REG_INT_ENABLE, 32'h7F, 4'hF, 1, 1, "INT_ENABLE with every bit");

      // INT_STATUS clears only the bits written with 1, in strobed lanes
      irq_write(REG_INT_STATUS, 32'h7E, 4'hF, 1, 1, "INT_STATUS written with the other bits");
      irq_write(REG_INT_STATUS, 32'h01, 4'h0, 1, 1, "INT_STATUS written with no strobe");
      expect_reg(REG_INT_STATUS, 32'h1, "INT_STATUS after writes that clear nothing");
      irq_write(REG_INT_STATUS, 32'h01, 4'h1, 1, 0, "INT_STATUS bit 0 written with 1");
      expect_reg(REG_INT_STATUS, 0, "INT_STATUS after its bit was cleared");
      expect_log("log after INT_STATUS was cleared", LOG_ECC_CORR, first, cl2_ecc_injector::syndrome_of('{3}));

      // A second event while the log is valid only counts
      error_event(LOG_ECC_UNCORR, 0, 1, second, 5);
      expect_irq(1, "uncorrectable error with every bit enabled");
      expect_reg(REG_INT_STATUS, 32'h2, "INT_STATUS after an uncorrectable error");
      expect_log("second event", LOG_ECC_CORR, first, cl2_ecc_injector::syndrome_of('{3}));
      expect_reg(REG_ERR_OVERFLOW, 1, "ERR_OVERFLOW after an event not logged");
      expect_reg(REG_CNT_ECC_UNCORR, 1, "CNT_ECC_UNCORR after one event");
      expect_sum("two events", 1);
      drop_bad_line(second);

      // ERR_CLEAR acts on bit 0 only
      env.apb.write(REG_ERR_CLEAR, 32'hFFFF_FFFE);
      expect_log("ERR_CLEAR written with bit 0 low", LOG_ECC_CORR, first, cl2_ecc_injector::syndrome_of('{3}));
      env.apb.write(REG_ERR_CLEAR, 32'h1);
      env.apb.read(REG_ERR_INFO, value);
      if (value[0]) fail($sformatf("ERR_INFO %h after ERR_CLEAR", value));
      error_event(LOG_FILL_BUS, geom.banks - 1, 2, third);
      expect_log("event after ERR_CLEAR", LOG_FILL_BUS, third);
      expect_sum("three events", 2);

      // Each status bit is cleared on its own while the others keep irq up
      expect_reg(REG_INT_STATUS, 32'h6, "INT_STATUS after a fill error");
      irq_write(REG_INT_STATUS, 32'h4, 4'hF, 1, 1, "INT_STATUS bit 2 cleared, bit 1 set");
      irq_write(REG_INT_ENABLE, 32'h7D, 4'hF, 1, 0, "INT_ENABLE without bit 1");
      irq_write(REG_INT_ENABLE, 32'h02, 4'h1, 0, 1, "INT_ENABLE bit 1 alone");
      irq_write(REG_INT_STATUS, 32'h2, 4'hF, 1, 0, "INT_STATUS bit 1 cleared");

      // Maintenance done raises bit 5 with no error bit
      env.apb.write(REG_INT_ENABLE, 32'h20);
      empty_mnt_op();
      expect_reg(REG_INT_STATUS, 32'h20, "INT_STATUS after a maintenance operation");
      expect_irq(1, "maintenance done enabled");
      irq_write(REG_INT_STATUS, 32'h20, 4'hF, 1, 0, "INT_STATUS bit 5 cleared");
      env.apb.write(REG_INT_ENABLE, 32'h7F);

      // Counters saturate and take written values lane by lane
      clear_errors();
      env.apb.write(REG_ERR_OVERFLOW, 0);
      env.apb.write(REG_CNT_BUS_ERR, 32'hFFFF_FFFE);
      error_event(LOG_FILL_BUS, 0, 4, extra);
      expect_reg(REG_CNT_BUS_ERR, 32'hFFFF_FFFF, "CNT_BUS_ERR one below saturation after one event");
      error_event(LOG_FILL_BUS, 1 % geom.banks, 5, extra);
      expect_reg(REG_CNT_BUS_ERR, 32'hFFFF_FFFF, "CNT_BUS_ERR saturated after another event");
      expect_reg(REG_ERR_OVERFLOW, 1, "ERR_OVERFLOW after two fill errors");
      env.apb.write(REG_ERR_OVERFLOW, 32'hFFFF_FFFE);
      env.apb.write(REG_CNT_ECC_CORR, 32'hFFFF_FFF0);
      error_event(LOG_ECC_CORR, 2 % geom.banks, 6, extra, 7);
      error_event(LOG_ECC_CORR, 3 % geom.banks, 7, extra, 1);
      expect_reg(REG_ERR_OVERFLOW, 32'hFFFF_FFFF, "ERR_OVERFLOW saturated");
      expect_reg(REG_CNT_ECC_CORR, 32'hFFFF_FFF2, "CNT_ECC_CORR after two events");
      error_event(LOG_FILL_BUS, 0, 0, extra);
      expect_reg(REG_ERR_OVERFLOW, 32'hFFFF_FFFF, "ERR_OVERFLOW still saturated");
      env.apb.write(REG_CNT_BUS_ERR, 32'h1234_5678, 0, 4'b0101);
      expect_reg(REG_CNT_BUS_ERR, 32'hFF34_FF78, "CNT_BUS_ERR written in lanes 0 and 2");
      env.apb.write(REG_ERR_OVERFLOW, 32'h0000_0000, 0, 4'b1000);
      expect_reg(REG_ERR_OVERFLOW, 32'h00FF_FFFF, "ERR_OVERFLOW written in lane 3");
      read_errors(regs);
      if (regs.info[3:1] != LOG_FILL_BUS || regs.addr[43:6] == 0)
        fail($sformatf("ERR_INFO %h after the counter writes", regs.info));
      clear_errors();
      env.apb.write(REG_ERR_OVERFLOW, 0);
      irq_write(REG_INT_STATUS, 32'h7F, 4'hF, 0, 0, "INT_STATUS with nothing set");
      env.finish();
    endtask

    // Loads of lines with flipped bits in several banks, sent by several
    // cores in one cycle. When every first beat comes in one cycle the
    // events were reported together, and the log must hold the lowest bank
    // and, in it, the lowest type.
    task test_errlog_banks();
      int rounds = arg("rounds", 24);
      int together = 0;
      need_ecc();
      if (geom.banks < 4) fail("the test needs four banks");
      set_latency(4, 30);
      bring_up();
      env.apb.write(REG_INT_ENABLE, 0);
      for (int round = 0; round < rounds; round++) begin
        int cores[$] = '{0, 1, 2, 3, 4, 5, 6, 7};
        bit [2:0] kind[4];
        bit used[4];
        line_t lines[4];
        int core_of[4];
        int word_of[4];
        int expect_corrected = 0, expect_uncorrectable = 0, events = 0;
        int lowest = -1;
        longint beat = -1;
        bit same = 1;
        bit [31:0] overflow;
        cl2_err_regs regs;
        string what;

        // Banks, kinds and cores of the round
        cores.shuffle();
        for (int b = 0; b < 4; b++) begin
          used[b] = (round < 4) || $urandom_range(99) < 60;
          kind[b] = (round < 2 || $urandom_range(99) < 60) ? LOG_ECC_CORR : LOG_ECC_UNCORR;
        end
        if (round == 2) used = '{0, 1, 1, 1};
        if (round == 3) begin
          kind = '{LOG_ECC_CORR, LOG_ECC_UNCORR, LOG_ECC_CORR, LOG_ECC_CORR};
          used = '{0, 1, 1, 1};
        end
        if (round == 1) cores = '{3, 2, 1, 0, 4, 5, 6, 7};
        if (round == 0) cores = '{0, 1, 2, 3, 4, 5, 6, 7};
        for (int b = 0; b < 4; b++) if (used[b]) events++;
        if (events < 2) begin
          used[0] = 1;
          used[3] = 1;
          events = 0;
          for (int b = 0; b < 4; b++) if (used[b]) events++;
        end

        // Lines in the L2 with one or two bits flipped, no L1 holding them
        for (int b = 0; b < 4; b++) begin
          int way;
          if (!used[b]) continue;
          core_of[b] = cores[b];
          word_of[b] = $urandom_range(WORDS - 1);
          lines[b] = fresh_line(b, $urandom_range(geom.sets - 1));
          uncached_line(lines[b], kind[b] == LOG_ECC_CORR ? $urandom_range(1) : 0, cores[4 + b % 4]);
          way = find_way(lines[b]);
          ecc.flip(lines[b], way, word_of[b], $urandom_range(63));
          if (kind[b] == LOG_ECC_UNCORR) begin
            ecc.flip(lines[b], way, word_of[b], 64 + $urandom_range(7));
            model.ecc_bad[lines[b]] = 1;
            expect_uncorrectable++;
          end else expect_corrected++;
          if (lowest < 0) lowest = b;
        end
        clear_errors();
        env.apb.write(REG_ERR_OVERFLOW, 0);
        what = $sformatf("round %0d, banks %p kinds %p cores %p", round, used, kind, core_of);

        // The loads, pushed together
        for (int b = 0; b < 4; b++) if (used[b]) load(core_of[b], lines[b], word_of[b]);
        env.wait_idle();
        for (int b = 0; b < 4; b++)
          if (used[b]) begin
            cl2_l1_request entry = last(core_of[b], lines[b]);
            bit [1:0] status = (kind[b] == LOG_ECC_CORR) ? CL2_STATUS_OKAY : CL2_STATUS_ECC_ERR;
            if (entry.rsp_status != status) fail($sformatf("%s: bank %0d answered %0d", what, b, entry.rsp_status));
            if (beat < 0) beat = entry.first_beat_cycle;
            else if (entry.first_beat_cycle != beat) same = 0;
          end

        read_errors(regs);
        env.apb.read(REG_ERR_OVERFLOW, overflow);
        $display("%s: first beats together %0d, ERR_INFO %h, overflow %0d", what, same, regs.info, overflow);
        if (regs.corrected != expect_corrected || regs.uncorrectable != expect_uncorrectable)
          fail($sformatf("%s: counted %0d corrected and %0d uncorrectable, %0d and %0d expected", what, regs.corrected,
                         regs.uncorrectable, expect_corrected, expect_uncorrectable));
        if (overflow != events - 1) fail($sformatf("%s: ERR_OVERFLOW %0d, %0d expected", what, overflow, events - 1));
        if (regs.status[4:0] != {3'b0, expect_uncorrectable > 0, expect_corrected > 0})
          fail($sformatf("%s: INT_STATUS %h", what, regs.status));
        if (same) begin
          together++;
          expect_log(what, kind[lowest], lines[lowest]);
        end else begin
          int logged = int'(regs.info[17:16]);
          if (!regs.info[0] || !used[logged] || regs.info[3:1] != kind[logged] || regs.addr != {lines[logged], 6'b0})
            fail($sformatf("%s: ERR_INFO %h ERR_ADDR %h names no event of the round", what, regs.info, regs.addr));
        end
        for (int b = 0; b < 4; b++) if (used[b] && kind[b] == LOG_ECC_UNCORR) drop_bad_line(lines[b]);
      end
      $display("%0d of %0d rounds with every first beat in one cycle", together, rounds);
      if (together < rounds / 2) fail("too few rounds with the events in one cycle");
      clear_errors();
      env.apb.write(REG_ERR_OVERFLOW, 0);
      env.finish();
    endtask

    // I/O ORDER PER ID
    // Chains of bursts on one ID each, over many IDs with R and B held back.
    // The first read of a chain meets a line modified in an L1 or missing
    // from the L2, the later ones L2 hits, and each read of a chain has
    // its own length, so a later read answered first breaks the RLAST
    // count or the data. The writes of a chain cover the same bytes of
    // their line, and only the last one's data may remain.
    function line_t io_line(int bank, int set, int room = 1);
      line_t la;
      do la = fresh_line(bank, set); while (la[5:0] > 6'(64 - room));
      return la;
    endfunction

    task test_io_id_chains();
      int ids = arg("ids", 16);
      int depth = arg("depth", 4);
      int rounds = arg("rounds", 3);
      int checked_reads = 0, checked_writes = 0;
      set_latency(20, 120);
      env.knobs.snoop_delay = 20;
      env.knobs.drop_on_shared_pct = 0;
      io_setup();
      io.valid_gap_pct = 10;
      io.r_ready_pct = arg("r_ready", 15);
      io.b_ready_pct = arg("b_ready", 15);
      io.max_reads = 64;
      io.max_writes = 64;
      io.w_early_pct = 20;
      bring_up();
      if (!env.build.has_io) fail("the build has no I/O-coherent port");
      for (int round = 0; round < rounds; round++) begin
        cl2_io_xfer reads[$];
        line_t read_lines[$];
        line_data_t read_images[$];
        cl2_io_xfer writes[$];
        line_t write_lines[$];
        line_data_t write_images[$];
        int order[$];

        // Lines and their state
        for (int id = 0; id < ids; id++) begin
          int beats[$];
          for (int k = 0; k < depth; k++) beats.push_back(k + 1);
          beats.shuffle();
          for (int k = 0; k < depth; k++) begin
            line_t la = fresh_line((id + k) % geom.banks, (round + k) % geom.sets);
            cl2_io_xfer xfer = io_burst(0, {la, 6'b0}, beats[k], 4, AXI_INCR, 6'(id));
            if (k > 0) uncached_line(la, k % 2, id % CL2_NCORE);
            else if (id % 2 == 0) store(id % CL2_NCORE, la, id % WORDS);
            reads.push_back(xfer);
            read_lines.push_back(la);
          end
          begin
            line_t la = io_line(id % geom.banks, round % geom.sets, 2);
            int offset = $urandom_range(3);
            if (id % 3 == 0) store((id + 1) % CL2_NCORE, la, 0);
            else if (id % 3 == 1) begin
              load((id + 2) % CL2_NCORE, la);
              load((id + 5) % CL2_NCORE, la);
            end
            for (int k = 0; k < depth; k++) begin
              // The first write of a chain runs on into the next line
              cl2_io_xfer xfer = (k == 0) ? io_burst(1, {la, 6'b0} + 44'(8 * offset), 8 + (8 - offset) / 2, 3,
                                                     AXI_INCR, 6'(32 + id)) :
                                            io_burst(1, {la, 6'b0} + 44'(8 * offset), 4, 3, AXI_INCR, 6'(32 + id));
              foreach (xfer.strb[n]) xfer.strb[n] = xfer.lanes(n);
              writes.push_back(xfer);
            end
            write_lines.push_back(la);
          end
        end
        env.wait_idle();
        foreach (read_lines[i]) read_images.push_back(model.latest(read_lines[i]));
        foreach (write_lines[i]) begin
          line_data_t image = model.latest(write_lines[i]);
          for (int k = 0; k < depth; k++) begin
            cl2_io_xfer xfer = writes[i * depth + k];
            for (int n = 0; n < xfer.count(); n++) begin
              bit [43:0] at = xfer.beat_addr(n);
              if (line_t'(at >> 6) != write_lines[i]) continue;
              for (int lane = 0; lane < 32; lane++)
                if (xfer.strb[n][lane]) image[(int'(at[5]) * 32 + lane)*8+:8] = xfer.data[n][lane*8+:8];
            end
          end
          write_images.push_back(image);
        end

        // Chains interleaved over the IDs, each chain in its own order
        for (int k = 0; k < depth; k++)
          for (int id = 0; id < ids; id++) order.push_back(id * depth + k);
        foreach (order[i]) begin
          io.push(reads[order[i]]);
          io.push(writes[order[i]]);
        end
        while (!io.idle()) env.wait_cycles(1);
        env.wait_idle();

        // Exact data of every read and of every written line
        foreach (reads[i]) begin
          line_data_t data;
          bit [63:0] covered;
          io_bytes(reads[i], read_lines[i], data, covered);
          foreach (reads[i].resp[n])
            if (reads[i].resp[n] != AXI_OKAY) fail($sformatf("round %0d %s: RRESP %0d", round, reads[i].describe(),
                                                             reads[i].resp[n]));
          if (!io_matches(read_images[i], data, covered))
            fail($sformatf("round %0d %s: data %h, line holds %h", round, reads[i].describe(), data, read_images[i]));
          checked_reads++;
        end
        foreach (writes[i])
          if (writes[i].resp[0] != AXI_OKAY) fail($sformatf("round %0d %s: BRESP %0d", round, writes[i].describe(),
                                                           writes[i].resp[0]));
        foreach (write_lines[i]) begin
          int core = (i + 3) % CL2_NCORE;
          if (model.latest(write_lines[i]) != write_images[i])
            fail($sformatf("round %0d: line %h of ID %0d holds %h, the chain in AW order gives %h", round,
                           write_lines[i], 32 + i, model.latest(write_lines[i]), write_images[i]));
          load(core, write_lines[i]);
          core_idle(core);
          if (env.agents[core].contents[write_lines[i]] != write_images[i])
            fail($sformatf("round %0d: core %0d reads %h from line %h of ID %0d, %h expected", round, core,
                           env.agents[core].contents[write_lines[i]], write_lines[i], 32 + i, write_images[i]));
          checked_writes++;
        end
        evict_all();
      end
      io.report();
      model.io_report();
      $display("reads checked %0d, written lines checked %0d", checked_reads, checked_writes);
      env.finish();
    endtask

    // SAME-ID WRITES AS DATA AND FLAG
    // Each ID writes a data burst over two lines (one modified in an L1 and
    // merged, one missing from the L2) and then one word of a flag line the
    // L2 holds. Cores poll the flags, and a core that sees a flag must then
    // read both data lines as written.
    cl2_io_xfer flag_data[$];
    cl2_io_xfer flag_write[$];
    line_t flag_data_line[$];
    line_t flag_line[$];
    int flag_word[$];
    int flag_polls, flag_during_data, flag_early, flag_seen;

    task test_io_write_flags();
      int rounds = arg("rounds", 6);
      int ids = arg("ids", 8);
      set_latency(60, 140);
      env.knobs.snoop_delay = 30;
      env.knobs.drop_on_shared_pct = 0;
      io_setup();
      io.valid_gap_pct = 10;
      io.b_ready_pct = 50;
      io.max_writes = 64;
      bring_up();
      if (!env.build.has_io) fail("the build has no I/O-coherent port");
      for (int round = 0; round < rounds; round++) begin
        longint stop;
        flag_data.delete();
        flag_write.delete();
        flag_data_line.delete();
        flag_line.delete();
        flag_word.delete();

        for (int id = 0; id < ids; id++) begin
          line_t la = io_line(id % geom.banks, (round + id) % geom.sets, 2);
          line_t fl = fresh_line((id + 1) % geom.banks, (round + id + 1) % geom.sets);
          int fw = $urandom_range(WORDS - 1);
          cl2_io_xfer data = io_burst(1, {la, 6'b0}, 4, 5, AXI_INCR, 6'(id));
          cl2_io_xfer flag = io_burst(1, {fl, 6'b0} + 44'(8 * fw), 1, 3, AXI_INCR, 6'(id));
          store(4 + id % 4, la, $urandom_range(WORDS - 1));
          uncached_line(fl, 0, id % 4);
          data.strb[0] = data.strb[0] | 32'h1;
          data.strb[2] = '1;
          data.strb[3] = '1;
          flag.strb[0] = flag.lanes(0);
          flag.data[0] = {4{32'hF1A6_0000 | 32'(round << 8 | id), 32'hC0FF_EE00 | 32'(id)}};
          flag_data.push_back(data);
          flag_write.push_back(flag);
          flag_data_line.push_back(la);
          flag_line.push_back(fl);
          flag_word.push_back(fw);
        end
        env.wait_idle();
        foreach (flag_data[id]) begin
          io.push(flag_data[id]);
          io.push(flag_write[id]);
        end

        // Cores 0 to 5 poll until every flag burst has its B. A flag line
        // that a poller evicts while the I/O write's snoop of it still waits
        // in the bank stays busy until that snoop is answered, and four
        // pollers then began too few polls inside the data bursts.
        stop = env.cycle + 20000;
        while (env.cycle < stop && flags_open())
          fork
            poll_flag(0);
            poll_flag(1);
            poll_flag(2);
            poll_flag(3);
            poll_flag(4);
            poll_flag(5);
          join
        if (flags_open()) fail($sformatf("round %0d: flag writes still open", round));
        env.wait_idle();
        foreach (flag_data[id])
          if (flag_data[id].resp[0] != AXI_OKAY || flag_write[id].resp[0] != AXI_OKAY)
            fail($sformatf("round %0d ID %0d: BRESP %0d and %0d", round, id, flag_data[id].resp[0],
                           flag_write[id].resp[0]));
        evict_all();
      end
      $display("flag polls %0d, %0d of them begun before the data burst's B, flags seen %0d, %0d of them by those",
               flag_polls, flag_during_data, flag_seen, flag_early);
      if (flag_seen == 0 || flag_during_data < 10 * rounds) fail("too few polls while the data bursts were open");
      env.finish();
    endtask

    function bit flags_open();
      foreach (flag_write[id]) if (flag_write[id].finished < 0) return 1;
      return 0;
    endfunction

    // Polls the flag of an ID whose writes are still open, if any
    task automatic poll_flag(int core);
      int open[$];
      int id, fw;
      line_t fl, la;
      cl2_io_xfer data;
      bit data_open;
      word_t token;
      foreach (flag_write[i]) if (flag_write[i].finished < 0) open.push_back(i);
      id = open.size() > 0 ? open[$urandom_range(open.size() - 1)] : $urandom_range(flag_data.size() - 1);
      fl = flag_line[id];
      la = flag_data_line[id];
      fw = flag_word[id];
      data = flag_data[id];
      data_open = data.finished < 0;
      token = flag_write[id].data[0][(fw%4)*64+:64];
      load(core, fl, fw);
      core_idle(core);
      flag_polls++;
      flag_during_data += data_open;
      if (env.agents[core].state.exists(fl) && env.agents[core].contents[fl][fw*64+:64] == token) begin
        flag_seen++;
        flag_early += data_open;
        load(core, la);
        load(core, la + 1);
        core_idle(core);
        for (int n = 0; n < 4; n++) begin
          line_t at = la + line_t'(n / 2);
          for (int lane = 0; lane < 32; lane++)
            if (data.strb[n][lane] && env.agents[core].state.exists(at) &&
                env.agents[core].contents[at][((n % 2) * 32 + lane)*8+:8] != data.data[n][lane*8+:8])
              fail($sformatf("core %0d saw the flag of ID %0d in %h and then old data in %h byte %0d", core, id, fl,
                             at, (n % 2) * 32 + lane));
        end
        evict(core, la);
        evict(core, la + 1);
      end
      evict(core, fl);
      core_idle(core);
    endtask

    // SPARSE AND NARROW WRITE STROBES
    // An INCR burst of one transfer size over three lines, each line in
    // another state, with strobes of one byte per beat, every other byte,
    // random bytes, or none in one of the lines, plus stray strobes outside
    // the lanes. Every line must hold exactly the strobed bytes, and a line
    // the burst strobes nowhere must not be accessed.
    task test_io_sparse_strobes();
      int rounds = arg("rounds", 36);
      int skipped_rounds = 0;
      set_latency(4, 60);
      env.knobs.drop_on_shared_pct = 0;
      io_setup();
      bring_up();
      if (!env.build.has_io) fail("the build has no I/O-coherent port");
      for (int round = 0; round < rounds; round++) begin
        int size = round % 6;
        int bytes = 1 << size;
        int pattern = (round / 6) % 4;
        int skip = (round % 2 == 1) ? (round / 2) % 3 : -1;
        line_t base = io_line(round % geom.banks, round % geom.sets, 3);
        int offset = $urandom_range(63);
        int beats = (3 * 64 - (offset & ~(bytes - 1))) / bytes;
        cl2_io_xfer xfer, readback;
        line_data_t expected[3];
        bit [63:0] touched[3];
        mesi_t held[3][CL2_NCORE];
        int reads_before[3];
        string what;
        xfer = io_burst(1, {base, 6'b0} + 44'(offset), beats, size, AXI_INCR, 6'(round % 64));
        what = $sformatf("round %0d %s pattern %0d skipped line %0d", round, xfer.describe(), pattern, skip);

        // Line 0 modified in an L1, line 1 shared by two cores, line 2 absent
        // from the L2, rotated over the rounds
        for (int i = 0; i < 3; i++) begin
          line_t la = base + line_t'(i);
          case ((i + round) % 3)
            0: store((round + i) % CL2_NCORE, la, $urandom_range(WORDS - 1));
            1: begin
              load((round + i) % CL2_NCORE, la);
              load((round + i + 3) % CL2_NCORE, la);
            end
            default: ;
          endcase
        end
        env.wait_idle();

        // Strobes
        for (int n = 0; n < xfer.count(); n++) begin
          bit [31:0] lanes = xfer.lanes(n);
          bit [31:0] mask;
          int line_index = int'(line_t'(xfer.beat_addr(n) >> 6) - base);
          case (pattern)
            0: begin
              int lane = $urandom_range(31);
              while (!lanes[lane]) lane = $urandom_range(31);
              mask = 32'(1) << lane;
            end
            1: mask = lanes & ((n % 2) ? 32'hAAAA_AAAA : 32'h5555_5555);
            default: mask = lanes & $urandom();
          endcase
          if (line_index == skip) mask = 0;
          if (pattern != 1) mask |= $urandom() & ~lanes;
          xfer.strb[n] = mask;
        end

        for (int i = 0; i < 3; i++) begin
          line_t la = base + line_t'(i);
          expected[i] = model.latest(la);
          touched[i] = 0;
          foreach (env.agents[c]) held[i][c] = env.agents[c].get_state(la);
          reads_before[i] = memory_reads_of(la);
        end
        for (int n = 0; n < xfer.count(); n++) begin
          bit [43:0] at = xfer.beat_addr(n);
          int i = int'(line_t'(at >> 6) - base);
          bit [31:0] taken = xfer.strb[n] & xfer.lanes(n);
          for (int lane = 0; lane < 32; lane++)
            if (taken[lane]) begin
              expected[i][(int'(at[5]) * 32 + lane)*8+:8] = xfer.data[n][lane*8+:8];
              touched[i][int'(at[5]) * 32 + lane] = 1;
            end
        end

        snoops.delete();
        io_run(xfer);
        env.wait_idle();
        if (xfer.resp[0] != AXI_OKAY) fail($sformatf("%s: BRESP %0d", what, xfer.resp[0]));
        for (int i = 0; i < 3; i++) begin
          line_t la = base + line_t'(i);
          if (model.latest(la) != expected[i])
            fail($sformatf("%s: line %0d holds %h, expected %h", what, i, model.latest(la), expected[i]));
          if (touched[i] != 0) continue;
          skipped_rounds += (i == skip);
          if (snoops_to(la) != 0) fail($sformatf("%s: line %0d, strobed nowhere, was snooped", what, i));
          if (memory_reads_of(la) != reads_before[i])
            fail($sformatf("%s: line %0d, strobed nowhere, was read from memory", what, i));
          foreach (env.agents[c])
            if (env.agents[c].get_state(la) != held[i][c])
              fail($sformatf("%s: line %0d, strobed nowhere, went from %s to %s in core %0d", what, i,
                             held[i][c].name(), env.agents[c].get_state(la).name(), c));
        end

        // The same burst read back, and every line read by a core
        readback = io_burst(0, xfer.addr, xfer.count(), size, AXI_INCR, 6'(round % 64));
        io_run(readback);
        for (int i = 0; i < 3; i++) begin
          line_t la = base + line_t'(i);
          line_data_t data;
          bit [63:0] covered;
          io_bytes(readback, la, data, covered);
          if (!io_matches(expected[i], data, covered))
            fail($sformatf("%s: read back of line %0d gives %h, expected %h", what, i, data, expected[i]));
          load(7, la);
          core_idle(7);
          if (env.agents[7].contents[la] != expected[i])
            fail($sformatf("%s: core 7 reads line %0d as %h, expected %h", what, i, env.agents[7].contents[la],
                           expected[i]));
        end
        evict_all();
      end
      $display("%0d rounds with a line strobed nowhere", skipped_rounds);
      if (skipped_rounds == 0) fail("no burst left a line without strobes");
      model.io_report();
      env.finish();
    endtask

    function int memory_reads_of(line_t la);
      int count = 0;
      foreach (env.mems[p]) begin
        foreach (env.mems[p].completed[i]) if (env.mems[p].completed[i].line == la) count++;
        foreach (env.mems[p].reads[i]) if (env.mems[p].reads[i].line == la) count++;
      end
      return count;
    endfunction
