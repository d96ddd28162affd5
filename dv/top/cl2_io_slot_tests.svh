    // I/O WRITE SLOTS
    // The write tests below hold lines in the port's write slots, by a fill
    // that memory does not answer or by a bank whose MSHRs are all taken, and
    // check from the ports what the slots may and may not do meanwhile.
    longint slot_last_w_take;
    int slot_port_checks;
    int slot_trace = 0;

    // BVALID and RVALID stay up with the same payload until taken. With
    // +io_trace=<file> every cycle of the port's outputs is written out, so
    // two builds can be compared cycle by cycle.
    task automatic slot_port_watch();
      bit b_wait = 0, r_wait = 0;
      bit [5:0] bid, rid;
      bit [1:0] bresp, rresp;
      bit [255:0] rdata;
      bit rlast;
      string trace_name;
      if ($value$plusargs("io_trace=%s", trace_name)) slot_trace = $fopen(trace_name, "w");
      forever begin
        @(negedge env.sys.clk);
        #4;
        if (env.in_reset) begin
          b_wait = 0;
          r_wait = 0;
          continue;
        end
        if (slot_trace != 0)
          $fdisplay(slot_trace, "%0d aw %b w %b ar %b b %b %h %h r %b %h %h %b %h", env.cycle, io.vif.awready,
                    io.vif.wready, io.vif.arready, io.vif.bvalid, io.vif.bid, io.vif.bresp, io.vif.rvalid, io.vif.rid,
                    io.vif.rresp, io.vif.rlast, io.vif.rdata);
        if (b_wait && !(io.vif.bvalid && io.vif.bid == bid && io.vif.bresp == bresp))
          fail($sformatf("BVALID, BID or BRESP changed before BREADY (BID %0d BRESP %0d held)", bid, bresp));
        if (r_wait && !(io.vif.rvalid && io.vif.rid == rid && io.vif.rresp == rresp && io.vif.rdata == rdata &&
                        io.vif.rlast == rlast))
          fail($sformatf("RVALID or the R payload changed before RREADY (RID %0d held)", rid));
        b_wait = io.vif.bvalid && !io.vif.bready;
        r_wait = io.vif.rvalid && !io.vif.rready;
        bid = io.vif.bid;
        bresp = io.vif.bresp;
        rid = io.vif.rid;
        rresp = io.vif.rresp;
        rdata = io.vif.rdata;
        rlast = io.vif.rlast;
        if (io.vif.wvalid && io.vif.wready) slot_last_w_take = env.cycle;
        slot_port_checks++;
      end
    endtask

    // A run of fresh lines that no earlier line of these tests touched,
    // inside one 4 KB page, aligned to four lines when asked
    bit slot_used[line_t];

    function line_t new_run(int bank, int set, int count = 1, bit aligned = 0);
      line_t la;
      bit clash;
      do begin
        la = fresh_line(bank, set);
        if (aligned) la &= ~line_t'(3);
        clash = la[5:0] > 6'(64 - count);
        for (int k = 0; k < count; k++) clash |= slot_used.exists(la + line_t'(k));
      end while (clash);
      for (int k = 0; k < count; k++) slot_used[la + line_t'(k)] = 1;
      return la;
    endfunction

    task automatic slot_bring_up();
      set_latency(4, 40);
      env.knobs.drop_on_shared_pct = 0;
      io_setup();
      io.valid_gap_pct = 0;
      io.r_ready_pct = 100;
      io.b_ready_pct = 100;
      io.max_writes = 64;
      io.max_reads = 64;
      bring_up();
      if (!env.build.has_io) fail("the build has no I/O-coherent port");
      fork
        slot_port_watch();
      join_none
    endtask

    function void hold_fills(bit held);
      foreach (env.mems[p]) env.mems[p].ar_ready_pct = held ? 0 : 100;
    endfunction

    function void hold_master_ports(bit held);
      foreach (env.mems[p]) begin
        env.mems[p].ar_ready_pct = held ? 0 : 100;
        env.mems[p].aw_ready_pct = held ? 0 : 100;
        env.mems[p].w_ready_pct = held ? 0 : 100;
      end
    endfunction

    // LINE IMAGES
    function line_data_t io_overlay(line_data_t image, cl2_io_xfer xfer, line_t la);
      for (int n = 0; n < xfer.count(); n++) begin
        bit [43:0] at = xfer.beat_addr(n);
        bit [31:0] taken = xfer.strb[n] & xfer.lanes(n);
        if (line_t'(at >> 6) != la) continue;
        for (int lane = 0; lane < 32; lane++)
          if (taken[lane]) image[(int'(at[5]) * 32 + lane)*8+:8] = xfer.data[n][lane*8+:8];
      end
      return image;
    endfunction

    function bit [63:0] io_touched(cl2_io_xfer xfer, line_t la);
      bit [63:0] mask = 0;
      for (int n = 0; n < xfer.count(); n++) begin
        bit [43:0] at = xfer.beat_addr(n);
        bit [31:0] taken = xfer.strb[n] & xfer.lanes(n);
        if (line_t'(at >> 6) != la) continue;
        for (int lane = 0; lane < 32; lane++) if (taken[lane]) mask[int'(at[5]) * 32 + lane] = 1;
      end
      return mask;
    endfunction

    function string byte_diff(line_data_t seen, line_data_t expected);
      string text = "";
      int shown = 0;
      for (int b = 0; b < 64 && shown < 4; b++)
        if (seen[8*b+:8] != expected[8*b+:8]) begin
          text = {text, $sformatf(" byte %0d %h (expected %h)", b, seen[8*b+:8], expected[8*b+:8])};
          shown++;
        end
      return text;
    endfunction

    // WAITING
    task automatic io_wait(cl2_io_xfer xfer, int limit, string what);
      longint stop = env.cycle + limit;
      while (xfer.finished < 0 && env.cycle < stop) env.wait_cycles(1);
      if (xfer.finished < 0) fail($sformatf("%s: %s not answered within %0d cycles", what, xfer.describe(), limit));
    endtask

    task automatic w_taken(cl2_io_xfer xfer, int limit, string what);
      longint stop = env.cycle + limit;
      while (xfer.beats < xfer.count() && env.cycle < stop) env.wait_cycles(1);
      if (xfer.beats < xfer.count())
        fail($sformatf("%s: %0d of %0d W beats of %s taken in %0d cycles", what, xfer.beats, xfer.count(),
                       xfer.describe(), limit));
    endtask

    // Waits until WVALID has been high with no W taken for quiet cycles
    task automatic w_stall(int quiet, int limit, string what);
      longint stop = env.cycle + limit;
      while (env.cycle < stop && !(io.vif.wvalid && env.cycle - slot_last_w_take >= quiet)) env.wait_cycles(1);
      if (!(io.vif.wvalid && env.cycle - slot_last_w_take >= quiet))
        fail($sformatf("%s: W never stalled for %0d cycles", what, quiet));
    endtask

    // One I/O read of a whole line, checked against an image
    task automatic io_read_line(line_t la, bit [5:0] id, string what, output line_data_t data, input int limit = 3000);
      cl2_io_xfer xfer = io_burst(0, {la, 6'b0}, 2, 5, AXI_INCR, id);
      bit [63:0] covered;
      io.push(xfer);
      io_wait(xfer, limit, what);
      io_bytes(xfer, la, data, covered);
      foreach (xfer.resp[n]) if (xfer.resp[n] != AXI_OKAY) fail($sformatf("%s: RRESP %0d", what, xfer.resp[n]));
    endtask

    task automatic io_read_check(line_t la, line_data_t expected, bit [5:0] id, string what, int limit = 3000);
      line_data_t data;
      io_read_line(la, id, what, data, limit);
      if (data != expected)
        fail($sformatf("%s: I/O read of %h gives%s", what, la, byte_diff(data, expected)));
    endtask

    task automatic core_read_check(int core, line_t la, line_data_t expected, string what);
      load(core, la);
      core_idle(core);
      if (!env.agents[core].state.exists(la)) fail($sformatf("%s: core %0d did not get line %h", what, core, la));
      if (env.agents[core].contents[la] != expected)
        fail($sformatf("%s: core %0d reads %h as%s", what, core, la,
                       byte_diff(env.agents[core].contents[la], expected)));
    endtask

    // Random strobes with at least one byte in the lanes of each beat that
    // falls in a line
    function void some_strobes(cl2_io_xfer xfer);
      foreach (xfer.strb[n]) begin
        bit [31:0] lanes = xfer.lanes(n);
        xfer.strb[n] = lanes & $urandom();
        if (xfer.strb[n] == 0) xfer.strb[n] = lanes & -lanes;
      end
    endfunction

    // Loads of cores 6 and 7, which have nothing else open
    task automatic hits_during_stall(line_t lines[$], string what);
      foreach (lines[i]) load(6 + i % 2, lines[i]);
      foreach (lines[i]) begin
        longint stop = env.cycle + 600;
        while (!env.agents[6 + i % 2].state.exists(lines[i]) && env.cycle < stop) env.wait_cycles(1);
        if (!env.agents[6 + i % 2].state.exists(lines[i]))
          fail($sformatf("%s: core %0d load of %h, an L2 hit, not answered while the write slots are full", what,
                         6 + i % 2, lines[i]));
      end
      foreach (lines[i]) evict(6 + i % 2, lines[i]);
    endtask

    // AWs of new bursts offered one after the other while W stalls. The AW
    // queue must take at least one and at most its two entries.
    task automatic aw_probe(line_t lines[$], bit [5:0] first_id, string what, ref cl2_io_xfer probes[$],
                            output int taken);
      taken = 0;
      foreach (lines[i]) begin
        cl2_io_xfer xfer = io_burst(1, {lines[i], 6'b0}, 1, 5, AXI_INCR, first_id + 6'(i));
        longint stop = env.cycle + 60;
        some_strobes(xfer);
        io.push(xfer);
        probes.push_back(xfer);
        while (xfer.addressed < 0 && env.cycle < stop) env.wait_cycles(1);
        if (xfer.addressed < 0) break;
        taken++;
      end
      if (taken < 1 || taken > 2)
        fail($sformatf("%s: %0d AWs taken while W stalled, the two-entry AW queue takes one or two", what, taken));
    endtask

    // ALL WRITE SLOTS FULL
    // Even rounds: a partial write whose fill memory does not answer is
    // followed by bursts of its AWID that fill every write slot of every
    // bank, and those lines wait for it in their slots. Odd rounds: core
    // misses hold every MSHR of bank 0 with the master ports stalled, and
    // writes of several AWIDs fill the slots of bank 0. In both, one more
    // burst must stall W, the AW queue must still take new bursts, and the
    // cores' L2 hits and I/O reads elsewhere must still be answered.
    task test_io_slots_full();
      int rounds = arg("rounds", 6);
      int slots_per_bank = 16 / geom.banks;
      int most_taken = 0, least_taken = 1 << 30;
      slot_bring_up();
      for (int round = 0; round < rounds; round++) begin
        string what = $sformatf("round %0d (%s)", round, round % 2 ? string'("loaded bank") : string'("AWID wait"));
        cl2_io_xfer writes[$], probes[$], reads[$];
        line_t lines[$], hits[$], probe_lines[$];
        line_data_t prior[line_t];
        int accepted = 0, overflow_taken, aw_taken;
        cl2_io_xfer overflow;

        // Lines the cores and the I/O reads find in the L2
        for (int b = 0; b < geom.banks; b++) begin
          line_t la = new_run(b, (round + 1) % geom.sets);
          uncached_line(la, round % 2, b % CL2_NCORE);
          if (round % 2 == 0 || b != 0) hits.push_back(la);
        end
        for (int i = 0; i < 4; i++) probe_lines.push_back(new_run((i + 1) % geom.banks, round % geom.sets));

        if (round % 2 == 0) begin
          line_t blocker = new_run(0, round % geom.sets);
          cl2_io_xfer first = io_burst(1, {blocker, 6'b0} + 44'($urandom_range(63)), 1, 0, AXI_INCR, 6'd1);
          first.strb[0] = first.lanes(0);
          hold_fills(1);
          writes.push_back(first);
          lines.push_back(blocker);

          // Groups of four lines, one line in each bank of four or four sets
          // of one bank
          for (int g = 0; g < 16 / 4; g++) begin
            line_t base = new_run(0, g % geom.sets, 4, 1);
            cl2_io_xfer xfer = io_burst(1, {base, 6'b0}, 8, 5, AXI_INCR, 6'd1);
            if (g % 2) some_strobes(xfer);
            else foreach (xfer.strb[n]) xfer.strb[n] = '1;
            writes.push_back(xfer);
            for (int k = 0; k < 4; k++) lines.push_back(base + line_t'(k));
          end
          foreach (lines[i]) prior[lines[i]] = model.latest(lines[i]);
          foreach (writes[i]) io.push(writes[i]);
          foreach (writes[i]) w_taken(writes[i], 600, {what, ", slots of the AWID wait"});
          accepted = 16;
        end else begin
          int lines_per_burst = (geom.banks == 1) ? 4 : 1;
          int bursts = slots_per_bank / lines_per_burst;
          line_t misses[$];
          hold_master_ports(1);
          env.knobs.max_outstanding = 6;
          for (int c = 0; c < 6; c++)
            for (int k = 0; k < 6; k++) begin
              line_t la = new_run(0, (c + k) % geom.sets);
              misses.push_back(la);
              load(c, la);
            end
          env.wait_cycles(200);
          for (int i = 0; i < bursts; i++) begin
            line_t base = new_run(0, i % geom.sets, lines_per_burst, lines_per_burst > 1);
            cl2_io_xfer xfer;
            xfer = io_burst(1, {base, 6'b0}, 2 * lines_per_burst, 5, AXI_INCR, 6'(8 + i));
            some_strobes(xfer);
            writes.push_back(xfer);
            for (int k = 0; k < lines_per_burst; k++) lines.push_back(base + line_t'(k));
          end
          foreach (lines[i]) prior[lines[i]] = model.latest(lines[i]);
          foreach (writes[i]) io.push(writes[i]);
          foreach (writes[i]) w_taken(writes[i], 600, {what, ", slots of bank 0"});
          accepted = lines.size();
        end

        // One more burst, whose first line finds no slot
        begin
          line_t base = new_run(0, (round + 2) % geom.sets, 4, geom.banks == 1 || round % 2 == 0);
          overflow = io_burst(1, {base, 6'b0}, 8, 5, AXI_INCR, 6'd20);
          some_strobes(overflow);
          for (int n = 0; n < overflow.count(); n++) begin
            line_t la = line_t'(overflow.beat_addr(n) >> 6);
            if (!prior.exists(la)) begin
              prior[la] = model.latest(la);
              lines.push_back(la);
            end
          end
          writes.push_back(overflow);
          io.push(overflow);
        end
        w_stall(300, 3000, what);
        overflow_taken = overflow.beats;
        if (overflow_taken >= overflow.count()) fail({what, ": every W beat of the burst past the slots was taken"});
        most_taken = overflow_taken > most_taken ? overflow_taken : most_taken;
        least_taken = overflow_taken < least_taken ? overflow_taken : least_taken;

        // AW, core hits and I/O reads while the slots are full
        aw_probe(probe_lines, 6'd24, what, probes, aw_taken);
        foreach (probes[i]) begin
          writes.push_back(probes[i]);
          prior[probe_lines[i]] = model.latest(probe_lines[i]);
          lines.push_back(probe_lines[i]);
        end
        hits_during_stall(hits, what);
        foreach (hits[i]) begin
          cl2_io_xfer xfer = io_burst(0, {hits[i], 6'b0}, 2, 5, AXI_INCR, 6'(40 + i));
          io.push(xfer);
          reads.push_back(xfer);
        end
        foreach (reads[i]) io_wait(reads[i], 1000, {what, ", I/O read of an L2 line while the write slots are full"});
        foreach (writes[i])
          if (writes[i].finished >= 0) fail($sformatf("%s: %s answered while its slots were held", what,
                                                      writes[i].describe()));
        if (overflow.beats != overflow_taken) fail({what, ": W moved while the slots were held"});
        foreach (probes[i]) if (probes[i].beats != 0) fail({what, ": W moved while the slots were held"});
        $display("%s: %0d lines waited in the port, %0d beats of the next burst taken, %0d AWs taken while W stalled",
                 what, accepted, overflow_taken, aw_taken);

        // Release, then every line against its image
        hold_master_ports(0);
        env.knobs.max_outstanding = 4;
        foreach (writes[i]) io_wait(writes[i], 20000, {what, ", after the release"});
        env.wait_idle();
        for (int i = 1; i < writes.size(); i++)
          if (writes[i].id == writes[0].id && writes[i].finished < writes[0].finished)
            fail($sformatf("%s: B of %s before the older burst of its AWID", what, writes[i].describe()));
        foreach (writes[i])
          if (writes[i].resp[0] != AXI_OKAY) fail($sformatf("%s: BRESP %0d for %s", what, writes[i].resp[0],
                                                           writes[i].describe()));
        foreach (lines[i]) begin
          line_data_t expected = prior[lines[i]];
          foreach (writes[w]) expected = io_overlay(expected, writes[w], lines[i]);
          if (model.latest(lines[i]) != expected)
            fail($sformatf("%s: line %h in the model%s", what, lines[i], byte_diff(model.latest(lines[i]), expected)));
          if (i % 3 == 0) io_read_check(lines[i], expected, 6'(i % 8), what);
          else if (i % 3 == 1) core_read_check(i % CL2_NCORE, lines[i], expected, what);
        end
        evict_all();
      end
      $display("beats of the burst past the slots taken: %0d to %0d, port rule checks %0d", least_taken, most_taken,
               slot_port_checks);
      io.report();
      model.io_report();
      env.finish();
    endtask

    // STROBE SHAPES
    // Bursts of one or two lines whose strobes make a full line, a full line
    // from narrow beats, a line short of one byte with a stray strobe on
    // that byte's lane in another beat, one byte, alternating bytes, a beat
    // with no strobes, a first beat partial by address and a last one by
    // strobes, narrow INCR bursts and WRAP bursts. Each line starts absent,
    // clean in the L2, modified in an L1 or shared by two.
    task test_io_strobe_shapes();
      int rounds = arg("rounds", 40);
      int full_lines = 0, merged_lines = 0, untouched_lines = 0;
      slot_bring_up();
      for (int round = 0; round < rounds; round++) begin
        int shape = round % 10;
        int state = (round / 10 + round) % 4;
        line_t base = new_run(round % geom.banks, round % geom.sets, shape == 8 ? 4 : 2, shape == 8);
        cl2_io_xfer xfer;
        line_data_t expected[2];
        bit [63:0] touched[2];
        mesi_t held[2][CL2_NCORE];
        int reads_before[2];
        string what;

        case (shape)
          0: xfer = io_burst(1, {base, 6'b0}, 4, 5);
          1, 2: xfer = io_burst(1, {base, 6'b0}, 16, 3);
          3: xfer = io_burst(1, {base, 6'b0} + 44'($urandom_range(127)), 1, 0);
          4: xfer = io_burst(1, {base, 6'b0}, 4, 5);
          5: xfer = io_burst(1, {base, 6'b0}, 8, 4);
          6: xfer = io_burst(1, {base, 6'b0} + 44'(1 + $urandom_range(30)), 4, 5);
          7: begin
            int size = $urandom_range(4);
            int offset = $urandom_range(63) & ~((1 << size) - 1);
            xfer = io_burst(1, {base, 6'b0} + 44'(offset), (128 - offset) >> size, size);
          end
          8: xfer = io_burst(1, {base + 1, 6'b0}, 4, 5, AXI_WRAP);
          default: xfer = io_burst(1, {base, 6'b0} + 44'(4 * $urandom_range(15)), 16, 2, AXI_WRAP);
        endcase
        xfer.id = 6'(round % 16);
        foreach (xfer.strb[n]) begin
          bit [31:0] lanes = xfer.lanes(n);
          case (shape)
            0, 1, 2, 8: xfer.strb[n] = lanes;
            4: xfer.strb[n] = lanes & ((n % 2) ? 32'hAAAA_AAAA : 32'h5555_5555);
            5: xfer.strb[n] = (n == 1) ? 32'h0 : lanes;
            6: xfer.strb[n] = (n == 3) ? lanes & 32'(($urandom() | 1) & 32'h7FFF_FFFF) : lanes | ($urandom() & ~lanes);
            3: xfer.strb[n] = lanes & -lanes;
            default: xfer.strb[n] = (lanes & $urandom()) | (($urandom_range(3) == 0) ? $urandom() & ~lanes : 0);
          endcase
        end

        // One byte left out, its lane strobed in a beat that does not carry it
        if (shape == 2) begin
          int n = $urandom_range(15);
          int lane = 8 * (n % 4) + $urandom_range(7);
          int m = n;
          while (m % 4 == n % 4) m = $urandom_range(15);
          xfer.strb[n][lane] = 0;
          xfer.strb[m][lane] = 1;
        end
        what = $sformatf("round %0d shape %0d state %0d %s", round, shape, state, xfer.describe());

        for (int i = 0; i < 2; i++) begin
          line_t la = base + line_t'(i);
          case (state)
            1: uncached_line(la, 0, (round + i) % CL2_NCORE);
            2: store((round + i) % CL2_NCORE, la, $urandom_range(WORDS - 1));
            3: begin
              load((round + i) % CL2_NCORE, la);
              load((round + i + 3) % CL2_NCORE, la);
            end
            default: ;
          endcase
        end
        env.wait_idle();
        for (int i = 0; i < 2; i++) begin
          line_t la = base + line_t'(i);
          expected[i] = io_overlay(model.latest(la), xfer, la);
          touched[i] = io_touched(xfer, la);
          foreach (env.agents[c]) held[i][c] = env.agents[c].get_state(la);
          reads_before[i] = memory_reads_of(la);
        end

        snoops.delete();
        io_run(xfer);
        env.wait_idle();
        if (xfer.resp[0] != AXI_OKAY) fail($sformatf("%s: BRESP %0d", what, xfer.resp[0]));
        for (int i = 0; i < 2; i++) begin
          line_t la = base + line_t'(i);
          if (model.latest(la) != expected[i])
            fail($sformatf("%s: line %0d%s", what, i, byte_diff(model.latest(la), expected[i])));
          if (touched[i] == '1) full_lines++;
          else if (touched[i] != 0) merged_lines++;
          else begin
            untouched_lines++;
            if (snoops_to(la) != 0) fail($sformatf("%s: line %0d, strobed nowhere, was snooped", what, i));
            if (memory_reads_of(la) != reads_before[i])
              fail($sformatf("%s: line %0d, strobed nowhere, was read from memory", what, i));
            foreach (env.agents[c])
              if (env.agents[c].get_state(la) != held[i][c])
                fail($sformatf("%s: line %0d, strobed nowhere, changed state in core %0d", what, i, c));
            continue;
          end
          foreach (env.agents[c])
            if (env.agents[c].get_state(la) != MESI_I)
              fail($sformatf("%s: core %0d still holds line %0d after the B", what, c, i));
          io_read_check(la, expected[i], 6'(round % 8), what);
          core_read_check(7, la, expected[i], what);
        end
        evict_all();
      end

      // Slot reuse: in each bank a full line, then a line with one byte or
      // one half strobed, one write at a time, so that a slot freed by a
      // full line is taken next by a partial one
      for (int b = 0; b < geom.banks; b++)
        for (int k = 0; k < 2 * 16 / geom.banks; k++) begin
          line_t la = new_run(b, k % geom.sets);
          cl2_io_xfer xfer = io_burst(1, {la, 6'b0}, 2, 5, AXI_INCR, 6'(k % 4));
          line_data_t expected;
          string what = $sformatf("slot reuse bank %0d write %0d", b, k);
          uncached_line(la, k % 4 == 1, k % CL2_NCORE);
          if (k % 2 == 0) foreach (xfer.strb[n]) xfer.strb[n] = '1;
          else if (k % 4 == 1) begin
            xfer.strb[0] = 32'(1) << $urandom_range(31);
            xfer.strb[1] = 0;
          end else begin
            xfer.strb[0] = 0;
            xfer.strb[1] = '1;
          end
          expected = io_overlay(model.latest(la), xfer, la);
          io_run(xfer);
          if (xfer.resp[0] != AXI_OKAY) fail($sformatf("%s: BRESP %0d", what, xfer.resp[0]));
          io_read_check(la, expected, 6'(k % 8), what);
          if (k % 2 == 0) full_lines++;
          else merged_lines++;
        end
      $display("full lines %0d, merged lines %0d, lines strobed nowhere %0d", full_lines, merged_lines,
               untouched_lines);
      if (full_lines == 0 || merged_lines == 0 || untouched_lines == 0) fail("a kind of line was never written");
      model.io_report();
      env.finish();
    endtask

    // TWO AWIDS ON ONE LINE
    // Even rounds: write A waits in its slot behind an older burst of its
    // AWID whose fill memory does not answer, and write B of another AWID
    // to the same line must pass it. A read after A's data must see the line
    // as before, a read after B's B must see B and not A, and at the end A
    // lies over B. Odd rounds: A and B to a line absent from the L2 are both
    // in flight at the bank with a read between them, and each byte must end
    // as one of the writes left it. Memory is checked after a clean and
    // invalidate of the line.
    task test_io_same_line_ids();
      int rounds = arg("rounds", 12);
      int a_last = 0, b_last = 0;
      slot_bring_up();
      for (int round = 0; round < rounds; round++) begin
        line_t la = new_run(round % geom.banks, round % geom.sets);
        int state = (round / 2) % 3;
        int core = round % CL2_NCORE;
        bit [5:0] id_a = 6'(2 * round % 32), id_b = 6'(2 * round % 32 + 1);
        cl2_io_xfer blocker, first, second, read;
        line_data_t pre, expected, seen;
        bit [63:0] covered, mask_a, mask_b;
        bit [1:0] status;
        string what = $sformatf("round %0d line %h state %0d", round, la, state);
        first = io_burst(1, {la, 6'b0}, 2, 5, AXI_INCR, id_a);
        second = io_burst(1, {la, 6'b0}, 2, 5, AXI_INCR, id_b);
        some_strobes(first);
        some_strobes(second);
        if (round % 4 == 3) foreach (second.strb[n]) second.strb[n] &= ~first.strb[n];

        if (round % 2 == 0) begin
          // The line in the L2, clean, dirty or modified in an L1
          case (state)
            0: uncached_line(la, 0, core);
            1: uncached_line(la, 1, core);
            default: store(core, la, $urandom_range(WORDS - 1));
          endcase
          env.wait_idle();
          pre = model.latest(la);
          hold_fills(1);
          blocker = io_burst(1, {new_run((round + 1) % geom.banks, round % geom.sets), 6'b0}, 1, 5, AXI_INCR, id_a);
          some_strobes(blocker);
          io.push(blocker);
          io.push(first);
          w_taken(first, 600, what);

          read = io_burst(0, {la, 6'b0}, 2, 5, AXI_INCR, 6'd48);
          io.push(read);
          io_wait(read, 2000, {what, ", read after A's data"});
          io_bytes(read, la, seen, covered);
          if (read.resp[0] != AXI_OKAY || seen != pre)
            fail($sformatf("%s: read after A's data, A held by its AWID, gives%s", what, byte_diff(seen, pre)));

          io.push(second);
          io_wait(second, 3000, {what, ", B of another AWID while A waits"});
          if (first.finished >= 0) fail({what, ": A answered before the older burst of its AWID"});
          expected = io_overlay(pre, second, la);
          io_read_check(la, expected, 6'd49, {what, ", read after B's B"});
          core_read_check((core + 1) % CL2_NCORE, la, expected, {what, ", core load after B's B"});
          evict((core + 1) % CL2_NCORE, la);
          core_idle((core + 1) % CL2_NCORE);
          if (first.finished >= 0) fail({what, ": A answered before the older burst of its AWID"});

          hold_fills(0);
          io_wait(first, 20000, what);
          if (blocker.finished > first.finished) fail({what, ": B of A before the older burst of its AWID"});
          expected = io_overlay(expected, first, la);
          env.wait_idle();
          io_read_check(la, expected, 6'd51, {what, ", A over B"});
        end else begin
          pre = model.latest(la);
          hold_fills(1);
          io.push(first);
          w_taken(first, 600, what);
          env.wait_cycles($urandom_range(20));
          io.push(second);
          w_taken(second, 600, what);
          read = io_burst(0, {la, 6'b0}, 2, 5, AXI_INCR, 6'd48);
          io.push(read);
          env.wait_cycles(100);
          if (first.finished >= 0 || second.finished >= 0) fail({what, ": a write answered before its fill"});
          hold_fills(0);
          io_wait(first, 20000, what);
          io_wait(second, 20000, what);
          io_wait(read, 20000, what);
          env.wait_idle();

          // Each byte as one of the two orders left it
          mask_a = io_touched(first, la);
          mask_b = io_touched(second, la);
          expected = io_overlay(io_overlay(pre, first, la), second, la);
          io_read_line(la, 6'd51, what, seen);
          if (seen != expected) begin
            line_data_t other = io_overlay(io_overlay(pre, second, la), first, la);
            for (int b = 0; b < 64; b++)
              if (seen[8*b+:8] != expected[8*b+:8] && seen[8*b+:8] != other[8*b+:8])
                fail($sformatf("%s: byte %0d is %h, neither order of the writes gives it", what, b, seen[8*b+:8]));
            if ((mask_a & mask_b) == 0) fail({what, ": disjoint writes, and the line lost bytes of one"});
            a_last++;
          end else if ((mask_a & mask_b) != 0) b_last++;
          expected = seen;
        end
        foreach (first.resp[n]) if (first.resp[n] != AXI_OKAY) fail($sformatf("%s: BRESP %0d for A", what, first.resp[n]));
        foreach (second.resp[n])
          if (second.resp[n] != AXI_OKAY) fail($sformatf("%s: BRESP %0d for B", what, second.resp[n]));
        io_read_check(la, expected, 6'd50, {what, ", final read"});
        core_read_check((core + 2) % CL2_NCORE, la, expected, {what, ", final core load"});
        evict_all();

        // Memory after a clean and invalidate of the line
        mnt_command(MNT_CLEAN_INV_ADDR, la);
        mnt_wait(status, what);
        env.wait_idle();
        if (status != CL2_STATUS_OKAY) fail($sformatf("%s: OP_STATUS %0d", what, status));
        if (env.memory_at_b.value(la) != expected)
          fail($sformatf("%s: memory after the clean%s", what, byte_diff(env.memory_at_b.value(la), expected)));
      end
      $display("overlapping writes in flight together: A last %0d times, B last %0d times", a_last, b_last);
      io.report();
      model.io_report();
      env.finish();
    endtask

    // W TIMING AND B BACK-PRESSURE
    // Bursts of several AWIDs whose W beats come before their AW, with it,
    // long after it or with gaps between beats, to lines in every state,
    // with BREADY held low for a while in every other round. A burst sent W
    // first to an idle port must have a beat taken before its AW.
    task test_io_w_timing();
      int rounds = arg("rounds", 10);
      int early_checked = 0, most_early = 0, held_rounds = 0;
      slot_bring_up();
      for (int round = 0; round < rounds; round++) begin
        cl2_io_xfer writes[$];
        line_t lines[$];
        line_data_t prior[line_t];
        bit hold_b = round % 2;
        int b_seen_held = 0;
        string what = $sformatf("round %0d", round);

        for (int i = 0; i < 8; i++) begin
          int kind = (i + round) % 5;
          int size = (kind == 3) ? $urandom_range(3, 5) : 5;
          int beats = 2 + $urandom_range((128 >> size) - 2);
          line_t base = new_run((i + round) % geom.banks, i % geom.sets, 3);
          cl2_io_xfer xfer = io_burst(1, {base, 6'b0} + 44'(32 * $urandom_range(1)), beats, size, AXI_INCR,
                                      6'(i < 6 ? 32 + i : 32 + i - 6));
          if (i % 3 == 0) foreach (xfer.strb[n]) xfer.strb[n] = xfer.lanes(n);
          case (kind)
            0: xfer.aw_lag = 4 + $urandom_range(40);
            1: xfer.aw_lag = 0;
            2: xfer.w_lag = 100 + $urandom_range(300);
            3: xfer.w_gap = 1 + $urandom_range(5);
            default: ;
          endcase
          for (int k = 0; k < 3; k++) begin
            line_t la = base + line_t'(k);
            case ((i + k) % 4)
              0: store((i + k) % CL2_NCORE, la, $urandom_range(WORDS - 1));
              1: uncached_line(la, 1, (i + k) % CL2_NCORE);
              2: begin
                load((i + k) % CL2_NCORE, la);
                load((i + k + 4) % CL2_NCORE, la);
              end
              default: ;
            endcase
            lines.push_back(la);
          end
          writes.push_back(xfer);
        end
        env.wait_idle();
        foreach (lines[i]) prior[lines[i]] = model.latest(lines[i]);

        if (hold_b) io.b_ready_pct = 0;
        foreach (writes[i]) io.push(writes[i]);
        if (hold_b) begin
          env.wait_cycles(800);
          b_seen_held = io.vif.bvalid;
          foreach (writes[i]) if (writes[i].finished >= 0) fail({what, ": B taken while BREADY was low"});
          if (!b_seen_held) fail({what, ": no BVALID after 800 cycles with BREADY low"});
          held_rounds++;
          io.b_ready_pct = 30;
        end
        foreach (writes[i]) io_wait(writes[i], 20000, what);
        io.b_ready_pct = 100;
        env.wait_idle();

        foreach (writes[i]) begin
          if (writes[i].resp[0] != AXI_OKAY) fail($sformatf("%s: BRESP %0d for %s", what, writes[i].resp[0],
                                                           writes[i].describe()));
          for (int j = 0; j < i; j++)
            if (writes[j].id == writes[i].id && writes[j].finished > writes[i].finished)
              fail($sformatf("%s: B of %s before the older burst of its AWID", what, writes[i].describe()));
          if (writes[i].aw_lag >= 4 && i == 0) begin
            early_checked++;
            if (writes[i].w_before_aw == 0)
              fail($sformatf("%s: no W beat of %s taken in the %0d cycles before its AW", what, writes[i].describe(),
                             writes[i].aw_lag));
          end
          if (writes[i].w_before_aw > most_early) most_early = writes[i].w_before_aw;
        end
        foreach (lines[i]) begin
          line_data_t expected = prior[lines[i]];
          foreach (writes[w]) expected = io_overlay(expected, writes[w], lines[i]);
          if (model.latest(lines[i]) != expected)
            fail($sformatf("%s: line %h%s", what, lines[i], byte_diff(model.latest(lines[i]), expected)));
          if (i % 4 == 0) io_read_check(lines[i], expected, 6'(i % 8), what);
        end
        evict_all();
      end
      $display("W-first bursts checked on an idle port %0d, most beats before an AW %0d, rounds with B held %0d",
               early_checked, most_early, held_rounds);
      if (early_checked == 0) fail("no W-first burst met an idle port");
      io.report();
      model.io_report();
      env.finish();
    endtask

    // A LINE HELD BY A CORE WHILE ITS WRITE WAITS
    // A write waits in its slot behind an older burst of its AWID whose fill
    // memory does not answer. Meanwhile cores store to, load or write back
    // the line, which must all be answered from the L2. Once the fill is
    // let go the write must take every L1 copy away before its B and lie
    // over the cores' data.
    task test_io_slot_owned();
      int rounds = arg("rounds", 16);
      slot_bring_up();
      for (int round = 0; round < rounds; round++) begin
        line_t la = new_run(round % geom.banks, (round / 2) % geom.sets);
        int state = round % 4;
        int owner = round % CL2_NCORE, other = (round + 3) % CL2_NCORE;
        cl2_io_xfer blocker, xfer;
        line_data_t expected;
        string what;
        xfer = io_burst(1, {la, 6'b0}, 2, 5, AXI_INCR, 6'(round % 8));
        if (round % 8 < 4) some_strobes(xfer);
        else foreach (xfer.strb[n]) xfer.strb[n] = '1;
        what = $sformatf("round %0d line %h state %0d %s", round, la, state, round % 8 < 4 ? "partial" : "full line");

        // Modified in one L1, shared by two, or clean in the L2 only
        case (state)
          0, 3: store(owner, la, $urandom_range(WORDS - 1));
          1: begin
            load(owner, la);
            load(other, la);
          end
          default: uncached_line(la, 0, owner);
        endcase
        env.wait_idle();

        hold_fills(1);
        blocker = io_burst(1, {new_run((round + 1) % geom.banks, round % geom.sets), 6'b0}, 1, 5, AXI_INCR,
                           xfer.id);
        some_strobes(blocker);
        io.push(blocker);
        io.push(xfer);
        w_taken(xfer, 600, what);
        env.wait_cycles(20);

        // Cores at work on the line while the write waits
        case (state)
          0: begin
            store(owner, la, $urandom_range(WORDS - 1));
            load(other, la);
          end
          1: store(other, la, $urandom_range(WORDS - 1));
          2: begin
            store(owner, la, $urandom_range(WORDS - 1));
            store(other, la, $urandom_range(WORDS - 1));
          end
          default: evict(owner, la);
        endcase
        begin
          longint stop = env.cycle + 1500;
          while (!(env.agents[owner].idle() && env.agents[other].idle()) && env.cycle < stop) env.wait_cycles(1);
          if (!(env.agents[owner].idle() && env.agents[other].idle()))
            fail({what, ": core requests to the line not answered while the write waited in its slot"});
        end
        if (xfer.finished >= 0) fail({what, ": write answered before the older burst of its AWID"});
        expected = io_overlay(model.latest(la), xfer, la);

        hold_fills(0);
        io_wait(xfer, 20000, what);
        foreach (env.agents[c])
          if (env.agents[c].get_state(la) != MESI_I)
            fail($sformatf("%s: core %0d holds the line in %s at the B", what, c, env.agents[c].get_state(la).name()));
        if (xfer.resp[0] != AXI_OKAY) fail($sformatf("%s: BRESP %0d", what, xfer.resp[0]));
        env.wait_idle();
        io_read_check(la, expected, 6'(round % 8), {what, ", the write over the cores' data"});
        core_read_check(owner, la, expected, {what, ", the write over the cores' data"});
        evict_all();
      end
      model.io_report();
      env.finish();
    endtask
