    // BURST SHAPES OF THE I/O PORT
    // Every burst type with each size, length and start alignment, both
    // directions, from four IDs so that IDs are reused while open. The agent
    // checks each answer against the legality rules and the model checks the
    // data.
    task test_cov_io_shapes();
      line_t pool[$];
      int sent = 0;
      int lengths[$];
      int sizes[$] = '{0, 3, 4, 5, 6};
      bit [1:0] bursts[$] = '{AXI_FIXED, AXI_INCR, AXI_WRAP, 2'b11};
      set_latency(2, 40);
      io_setup();
      io.valid_gap_pct = 10;
      bring_up();
      env.make_pool(pool, 16, geom.sets < 4 ? geom.sets : 4, geom.banks);
      for (int write = 0; write < 2; write++)
        foreach (bursts[b]) begin
          case (bursts[b])
            AXI_INCR: lengths = '{1, 2, 3, 16, 17, 64, 256};
            AXI_WRAP: lengths = '{2, 3, 4, 8, 16};
            default: lengths = '{1, 4};
          endcase
          foreach (sizes[s])
            foreach (lengths[n])
              for (int align = 0; align < 3; align++) begin
                cl2_io_xfer xfer;
                line_t la = pool[$urandom_range(pool.size() - 1)];
                bit [43:0] addr = {la, 6'b0};
                // line start, a later size-aligned byte, a byte off the size
                if (align == 1) addr += 44'(1 << (sizes[s] > 5 ? 5 : sizes[s]));
                if (align == 2) addr += 44'd3;
                // A 256-beat INCR from a page start stays in its page at 16 bytes a beat
                if (bursts[b] == AXI_INCR && lengths[n] == 256 && align == 0) addr[11:0] = 12'h0;
                xfer = io_burst(write[0], addr, lengths[n], sizes[s], bursts[b], 6'(sent % 4 + (write ? 32 : 0)));
                io.push(xfer);
                sent++;
                env.wait_cycles($urandom_range(3));
              end
        end
      env.wait_idle();
      io.report();
      model.io_report();
      if (io.reads_done + io.writes_done != sent) fail("I/O bursts missing");
      env.finish();
    endtask

    // MAINTENANCE COMMANDS IN EVERY STATE
    // Each command and a flush are written while an operation runs, while a
    // flush runs and when idle. Commands written while busy, and OP values
    // above 3 at any time, get PSLVERR and leave their line alone.
    task test_cov_mnt_states();
      bit [31:0] value;
      bit [1:0] status;
      bit slverr;
      line_t la;
      line_t held;
      int port;
      longint release_cycle;
      set_latency(4, 30);
      env.knobs.drop_on_shared_pct = 0;

      // From the first cycle after reset, before the tags are initialized
      env.start();
      release_cycle = env.cycle;
      env.apb.access(1, REG_MNT_CMD, {29'h0, MNT_CLEAN_ADDR}, value, slverr);
      if (!slverr && env.cycle < release_cycle + geom.sets) fail("maintenance command taken before INIT_DONE");
      env.wait_credits();
      model.amo_checks = 1;
      model.amo_unit = env.build.has_atomics;
      fork
        watch();
      join_none
      if (!slverr) begin
        mnt_wait(status, "operation after reset");
        if (status != CL2_STATUS_OKAY) fail($sformatf("OP_STATUS %0d", status));
      end
      la = fresh_line(0, 0);
      held = fresh_line(1 % geom.banks, 1 % geom.sets);
      port = geom.port_of(la);
      load(4, held);
      env.wait_idle();

      // While an operation waits for its memory write
      uncached_line(la, 1, 0);
      env.wait_idle();
      env.mems[port].aw_ready_pct = 0;
      mnt_command(MNT_CLEAN_INV_ADDR, la);
      snoops.delete();
      refused_commands(held, "an operation");
      env.wait_cycles(40);
      env.mems[port].aw_ready_pct = 100;
      mnt_wait(status, "held operation");
      env.wait_idle();
      if (status != CL2_STATUS_OKAY) fail($sformatf("OP_STATUS %0d", status));
      if (snoops_to(held) != 0 || env.agents[4].get_state(held) != MESI_E)
        fail("a command refused during an operation reached its line");

      // While a flush runs
      for (int i = 0; i < 16; i++) uncached_line(fresh_line(i % geom.banks, i % geom.sets), 1, i % CL2_NCORE);
      env.wait_idle();
      foreach (env.mems[p]) env.mems[p].aw_ready_pct = 0;
      env.apb.write(REG_FLUSH_CTRL, 32'h1);
      refused_commands(fresh_line(2 % geom.banks, 2 % geom.sets), "a flush");
      env.wait_cycles(40);
      foreach (env.mems[p]) env.mems[p].aw_ready_pct = 100;
      do env.apb.read(REG_MNT_STATUS, value); while (value[0]);
      if (value[1] || value[6]) fail($sformatf("MNT_STATUS %h after the flush", value));
      env.apb.write(REG_INT_STATUS, 32'h60);

      // Idle: every operation is taken, OP values above 3 are refused
      for (int op = 0; op < 4; op++) begin
        line_t target = fresh_line(op % geom.banks, op % geom.sets);
        uncached_line(target, op[0], op);
        env.wait_idle();
        mnt_command(3'(op), target, ecc.way_of(target));
        mnt_wait(status, "idle operation");
        if (status != CL2_STATUS_OKAY) fail($sformatf("OP_STATUS %0d for OP %0d", status, op));
      end
      for (int op = 4; op < 8; op++) env.apb.write(REG_MNT_CMD, 32'(op), 1);
      env.wait_idle();
      env.finish();
    endtask

    // Every command while busy is refused with PSLVERR.
    task automatic refused_commands(line_t target, string what);
      bit [31:0] value;
      env.apb.read(REG_MNT_STATUS, value);
      if (!value[0]) fail($sformatf("MNT_STATUS %h during %s", value, what));
      env.apb.write(REG_MNT_ADDR_LO, {target[25:0], 6'b0});
      env.apb.write(REG_MNT_ADDR_HI, {20'h0, target[37:26]});
      for (int op = 0; op < 8; op++) env.apb.write(REG_MNT_CMD, 32'(op), 1);
      env.apb.write(REG_FLUSH_CTRL, 32'h1, 1);
    endtask
