    // HOT LINES
    // The eight cores and the I/O master on four lines of bank 0, two in each
    // of two sets. Cores load, store, upgrade, write back, evict and send
    // AMOs, and the I/O master reads lines and writes full and partial lines.
    // The model checks every answer and cl2_hit_wait_chk every wait, and the
    // latency of every core request and I/O burst is printed.
    task automatic hot_io_stream(line_t lines[$], int bursts, ref cl2_io_xfer sent[$]);
      io.max_writes = 1 << 30;
      io.max_reads = 1 << 30;
      io.valid_gap_pct = 0;
      io.b_ready_pct = 100;
      io.r_ready_pct = 100;
      io.w_early_pct = 20;
      while (sent.size() < bursts) begin
        line_t la = lines[$urandom_range(lines.size() - 1)];
        int kind = $urandom_range(2);
        cl2_io_xfer xfer;
        if (io.aw_queue.size() + io.ar_queue.size() >= 4) begin
          env.wait_cycles(1);
          continue;
        end

        // One-line read, full-line write or one strobed beat
        if (kind == 0) begin
          bit half = $urandom_range(1);
          xfer = io_burst(0, {la, half, 5'b0}, 2, 5, half ? AXI_WRAP : AXI_INCR, 6'($urandom_range(3)));
        end else if (kind == 1) begin
          xfer = full_line_write(la, 6'(32 + $urandom_range(3)));
        end else begin
          bit [31:0] mask = $urandom();
          xfer = io_burst(1, {la, 1'($urandom_range(1)), 5'b0}, 1, 5, AXI_INCR, 6'(32 + $urandom_range(3)));
          if (mask == 0 || mask == '1) mask = 32'h0F00_F0F0;
          xfer.strb[0] = mask;
        end
        io.push(xfer);
        sent.push_back(xfer);
        env.wait_cycles($urandom_range(6));
      end
    endtask

    task test_hot_line();
      int ops = arg("ops", 300);
      int bursts = arg("bursts", 400);
      int amo_pct = env.build.has_atomics ? arg("amo_pct", 8) : 0;
      line_t lines[$];
      cl2_io_xfer sent[$];
      int base[CL2_NCORE];
      int writebacks, evicts;
      string names[5] = '{"ReadShared", "ReadUnique", "CleanUnique", "AMO", "I/O"};
      int count[5], worst[5];
      longint sum[5];
      int io_count[3], io_worst[3];
      string io_names[3] = '{"I/O read", "I/O full-line write", "I/O partial write"};

      set_latency(2, 30);
      env.knobs.capacity = 4;
      env.knobs.credit_delay = 1;
      env.knobs.ack_delay = 2;
      env.knobs.snoop_delay = 3;
      env.knobs.drop_on_shared_pct = 20;
      io_setup();
      bring_up();
      if (!env.build.has_io) fail("the build has no I/O-coherent port");
      for (int i = 0; i < 4; i++) lines.push_back(fresh_line(0, i / 2));
      foreach (env.agents[c]) base[c] = env.agents[c].done.size();
      writebacks = model.stat_writebacks;
      evicts = model.stat_evicts;

      fork
        env.random_traffic(lines, ops, 35, 20, amo_pct);
        hot_io_stream(lines, bursts, sent);
      join
      env.wait_idle();
      writebacks = model.stat_writebacks - writebacks;
      evicts = model.stat_evicts - evicts;

      // Every core request
      foreach (env.agents[c])
        for (int i = base[c]; i < env.agents[c].done.size(); i++) begin
          cl2_l1_request entry = env.agents[c].done[i];
          int kind = int'(entry.req.opcode);
          int latency = int'(entry.first_beat_cycle - entry.req_cycle);
          $display("HOT_LINE core %0d %s %h REQ at %0d, %s status %0d at %0d, %0d cycles", c, names[kind],
                   entry.req.line, entry.req_cycle, cl2_ref_model::rsp_name(entry.rsp_opcode), entry.rsp_status,
                   entry.first_beat_cycle, latency);
          count[kind]++;
          sum[kind] += latency;
          if (latency > worst[kind]) worst[kind] = latency;
        end

      // Every I/O burst
      foreach (sent[i]) begin
        int kind = sent[i].write ? (sent[i].len == 1 ? 1 : 2) : 0;
        int latency = io_latency(sent[i]);
        $display("HOT_LINE I/O %s", io_times(sent[i]));
        io_count[kind]++;
        count[4]++;
        sum[4] += latency;
        if (latency > io_worst[kind]) io_worst[kind] = latency;
        if (latency > worst[4]) worst[4] = latency;
      end

      foreach (names[k])
        $display("HOT_LINE %s: %0d, average %0.1f, longest %0d cycles", names[k], count[k],
                 count[k] == 0 ? 0.0 : real'(sum[k]) / count[k], worst[k]);
      foreach (io_names[k]) $display("HOT_LINE %s: %0d, longest %0d cycles", io_names[k], io_count[k], io_worst[k]);
      $display("HOT_LINE WriteBacks %0d, Evicts %0d", writebacks, evicts);
      model.report();
      io.report();
      model.io_report();

      // The mix must have happened
      for (int k = 0; k < 3; k++) if (count[k] == 0) fail({"no ", names[k], " on the hot lines"});
      if (amo_pct > 0 && count[3] == 0) fail("no AMO on the hot lines");
      foreach (io_names[k]) if (io_count[k] == 0) fail({"no ", io_names[k], " on the hot lines"});
      if (writebacks == 0 || evicts == 0) fail("no WriteBack or no Evict on the hot lines");
      foreach (sent[i]) if (sent[i].finished < 0) fail({"I/O burst never answered: ", io_times(sent[i])});
      env.finish();
    endtask
