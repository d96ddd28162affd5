    // BANK PROBES
    // Random traffic shaped so that one corner of the bank is ordinary work:
    // full MSHRs, ReadShared gangs on lines no cache holds, WriteBacks
    // crossing snoops, victim writes held by memory, response slots held by
    // slow RSP credits and I/O reads, and maintenance under traffic. The
    // model and the L1 agents check every answer. Each profile also sets the
    // least number of times its corner must be seen, so that a change of the
    // traffic cannot leave it unreached and still pass.
    class cl2_probe_profile;
      int lines = 64;
      int sets_used = 4;
      int banks_used = 4;
      int ops = 400;  // per core and round
      int rounds = 3;
      int store_pct = 30;
      int evict_pct = 6;
      int capacity = 8;
      int max_outstanding = 4;
      int min_latency = 2;
      int max_latency = 86;
      int rsp_credits = 2;
      int snp_credits = 2;
      int credit_delay = 2;
      int ack_delay = 3;
      int snoop_delay = 2;
      int srsp_pct = 100;
      int evict_permille = 4;
      int drop_on_shared_pct = 20;
      int aw_ready_pct = 100;
      int w_ready_pct = 100;
      int gang_gap = 0;  // cycles between ReadShared gangs, at most, 0 for none
      int gang_size = 4;
      int gangs = 30;  // per round
      int io_gap = 0;  // cycles between I/O bursts, at most, 0 for none
      int io_write_pct = 50;
      int io_r_ready_pct = 80;
      int io_b_ready_pct = 80;
      int mnt_gap = 0;  // cycles between maintenance operations, at most, 0 for none
      int flush_pct = 0;

      // least counts the run must reach
      int want_mshr_full;  // cycles with every MSHR of a bank busy, summed
      int want_merged;  // DataShared grants with no other holder
      int want_crossing;  // snoops that met the core's own WriteBack or Evict
      int want_victim_meet;  // requests sent while a memory write of the line is open
      int want_snoop_meet;  // requests sent while another core owes a snoop of the line
      int want_forward;  // fills forwarded from the R beats
      int want_io;  // I/O bursts answered
      int want_mnt;  // maintenance operations
    endclass

    cl2_probe_profile probe;
    line_t probe_lines[$];  // pool and gang lines, for the by-way cleans
    bit probe_round_done;
    int probe_gangs;
    int probe_io_sent;
    int probe_mnt_done;
    int probe_flushes;
    int probe_victim_meets;
    int probe_snoop_meets;
    longint probe_credit_starved;  // core cycles with no RSP credit at the L2

    task run_probe(string name);
      probe = new();
      case (name)
        "probe_mshr_full": begin
          probe.lines = 96;
          probe.ops = 200;
          probe.store_pct = 25;
          probe.evict_pct = 4;
          probe.capacity = 14;
          probe.max_outstanding = 8;
          probe.min_latency = 150;
          probe.max_latency = 400;
          probe.gang_gap = 60;
          probe.gang_size = 5;
          probe.io_gap = 30;
          probe.io_write_pct = 30;
          probe.want_mshr_full = 2000;
          probe.want_merged = 50;
          probe.want_io = 100;
        end
        // Every request of the run goes to one set of one bank, so misses
        // wait for ways while the MSHRs fill
        "probe_pinned_mshr": begin
          probe.lines = 40;
          probe.sets_used = 1;
          probe.banks_used = 1;
          probe.ops = 120;
          probe.rounds = 2;
          probe.store_pct = 35;
          probe.capacity = 10;
          probe.max_outstanding = 8;
          probe.min_latency = 100;
          probe.max_latency = 250;
          probe.gang_gap = 80;
          probe.gang_size = 4;
          probe.want_mshr_full = 500;
          probe.want_merged = 10;
        end
        "probe_wb_race": begin
          probe.lines = 40;
          probe.sets_used = 1;
          probe.store_pct = 50;
          probe.evict_pct = 12;
          probe.evict_permille = 15;
          probe.drop_on_shared_pct = 0;
          probe.snoop_delay = 8;
          probe.srsp_pct = 60;
          probe.min_latency = 20;
          probe.max_latency = 120;
          probe.aw_ready_pct = 30;
          probe.w_ready_pct = 40;
          probe.gang_gap = 80;
          probe.gang_size = 3;
          probe.want_crossing = 200;
          probe.want_victim_meet = 200;
          probe.want_snoop_meet = 20;
        end
        "probe_rsp_pressure": begin
          probe.lines = 128;
          probe.capacity = 12;
          probe.max_outstanding = 6;
          probe.rsp_credits = 1;
          probe.credit_delay = 12;
          probe.ack_delay = 8;
          probe.min_latency = 2;
          probe.max_latency = 20;
          probe.io_gap = 3;
          probe.io_write_pct = 40;
          probe.io_r_ready_pct = 25;
          probe.io_b_ready_pct = 30;
          probe.gang_gap = 50;
          probe.want_forward = 200;
          probe.want_io = 400;
        end
        "probe_mnt_mix": begin
          probe.lines = 48;
          probe.sets_used = 2;
          probe.store_pct = 35;
          probe.evict_pct = 8;
          probe.max_outstanding = 6;
          probe.min_latency = 40;
          probe.max_latency = 200;
          probe.aw_ready_pct = 50;
          probe.gang_gap = 100;
          probe.io_gap = 20;
          probe.mnt_gap = 40;
          probe.flush_pct = 3;
          probe.want_mnt = 20;
          probe.want_io = 50;
        end
        default: fail({"unknown probe ", name});
      endcase
      probe.ops = arg("ops", probe.ops);
      probe.rounds = arg("rounds", probe.rounds);
      test_probe(name);
    endtask

    // SETUP
    function void probe_knobs();
      set_latency(probe.min_latency, probe.max_latency);
      env.knobs.capacity = probe.capacity;
      env.knobs.max_outstanding = probe.max_outstanding;
      env.knobs.rsp_credits = probe.rsp_credits;
      env.knobs.snp_credits = probe.snp_credits;
      env.knobs.credit_delay = probe.credit_delay;
      env.knobs.ack_delay = probe.ack_delay;
      env.knobs.snoop_delay = probe.snoop_delay;
      env.knobs.srsp_pct = probe.srsp_pct;
      env.knobs.evict_permille = probe.evict_permille;
      env.knobs.drop_on_shared_pct = probe.drop_on_shared_pct;
      foreach (env.mems[p]) begin
        env.mems[p].aw_ready_pct = probe.aw_ready_pct;
        env.mems[p].w_ready_pct = probe.w_ready_pct;
      end
      io_setup();
      io.r_ready_pct = probe.io_r_ready_pct;
      io.b_ready_pct = probe.io_b_ready_pct;
      io.w_early_pct = 20;
      io_gen.max_beats = 4;
    endfunction

    // PORT WATCH
    // A request is counted when its line has a memory write open, or when
    // another core has a snoop of the line still to answer.
    function bit write_open(line_t la);
      foreach (env.mems[p]) begin
        cl2_axi_memory mem = env.mems[p];
        foreach (mem.writes[i]) if (mem.writes[i].line == la) return 1;
        foreach (mem.responses[i]) if (mem.responses[i].line == la) return 1;
        if (mem.b_current != null && mem.b_current.line == la) return 1;
      end
      return 0;
    endfunction

    function bit snoop_owed(line_t la, int except);
      foreach (env.agents[c]) begin
        if (c == except) continue;
        foreach (env.agents[c].snoops[i]) if (env.agents[c].snoops[i].line == la) return 1;
      end
      return 0;
    endfunction

    task probe_watch();
      forever begin
        @(negedge env.sys.clk);
        #3;
        if (env.in_reset) continue;
        foreach (env.agents[c]) begin
          virtual cl2_core_if vif = env.agents[c].vif;
          if (env.agents[c].rsp_credits_at_l2 == 0) probe_credit_starved++;
          if (!vif.req_valid) continue;
          if (write_open(line_t'(vif.req_addr >> 6))) probe_victim_meets++;
          if (snoop_owed(line_t'(vif.req_addr >> 6), c)) probe_snoop_meets++;
        end
      end
    endtask

    // TRAFFIC THREADS
    // A gang is a ReadShared of a fresh line from several cores at once,
    // now and then with a store of another core chained behind it
    task probe_gang_traffic();
      int sent = 0;
      while (!probe_round_done && sent < probe.gangs) begin
        line_t seed_line = probe_lines[$urandom_range(probe.lines - 1)];
        line_t la = fresh_line(geom.bank_of(seed_line), geom.set_of(seed_line));
        int cores[$];
        env.wait_cycles(1 + $urandom_range(probe.gang_gap));
        if (probe_round_done) break;
        for (int c = 0; c < CL2_NCORE; c++) cores.push_back(c);
        cores.shuffle();
        for (int i = 0; i < probe.gang_size; i++) load(cores[i], la, $urandom_range(WORDS - 1));
        if ($urandom_range(99) < 30) store(cores[probe.gang_size], la, $urandom_range(WORDS - 1));
        probe_lines.push_back(la);
        probe_gangs++;
        sent++;
      end
    endtask

    task probe_io_traffic();
      while (!probe_round_done) begin
        bit write = $urandom_range(99) < probe.io_write_pct;
        line_t la = probe_lines[$urandom_range(probe.lines - 1)];
        if (io.aw_queue.size() + io.ar_queue.size() < 8) begin
          io.push(io_gen.make(write, la, 6'($urandom_range(3) + (write ? 32 : 0))));
          probe_io_sent++;
        end
        env.wait_cycles(1 + $urandom_range(probe.io_gap));
      end
    endtask

    // One operation at a time, as in mnt_random. A by-way clean may reach
    // any line of its set, so the model is told about all of them.
    task probe_mnt_traffic();
      while (!probe_round_done) begin
        bit [2:0] op = 3'($urandom_range(3));
        line_t la = probe_lines[$urandom_range(probe.lines - 1)];
        int way = $urandom_range(15);
        line_t reached[$];
        bit [1:0] status;
        string what;
        env.wait_cycles(1 + $urandom_range(probe.mnt_gap));
        if (probe_round_done) break;
        if ($urandom_range(99) < probe.flush_pct) begin
          run_flush($sformatf("flush after %0d operations", probe_mnt_done));
          probe_flushes++;
          continue;
        end
        if (op[1]) begin
          foreach (probe_lines[i])
            if (geom.bank_of(probe_lines[i]) == geom.bank_of(la) && geom.set_of(probe_lines[i]) == geom.set_of(la))
              reached.push_back(probe_lines[i]);
        end else reached.push_back(la);
        what = $sformatf("operation %0d, %s of %h way %0d", probe_mnt_done, mnt_name(op), la, way);
        if (!op[0]) foreach (reached[i]) model.clean_begin(reached[i]);
        mnt_command(op, la, way);
        mnt_wait(status, what);
        if (!op[0]) foreach (reached[i]) model.clean_end(reached[i]);
        if (status != CL2_STATUS_OKAY) fail($sformatf("%s: OP_STATUS %0d", what, status));
        probe_mnt_done++;
      end
    endtask

    task probe_round(int round);
      line_t pool[$];
      for (int i = 0; i < probe.lines; i++) pool.push_back(probe_lines[i]);
      probe_round_done = 0;
      fork
        begin
          env.random_traffic(pool, probe.ops, probe.store_pct, probe.evict_pct);
          probe_round_done = 1;
        end
        if (probe.gang_gap > 0) probe_gang_traffic();
        if (probe.io_gap > 0) probe_io_traffic();
        if (probe.mnt_gap > 0) probe_mnt_traffic();
      join
      env.check_inclusion($sformatf("after round %0d", round + 1));
    endtask

    // COUNTS
    task automatic bank_event(int event_index, output longint total);
      total = 0;
      for (int b = 0; b < geom.banks; b++) begin
        longint value;
        read_count(perf_bank(b, event_index), value);
        total += value;
      end
    endtask

    function void expect_reach(string what, longint seen, int wanted);
      $display("PROBE %s %0d (at least %0d)", what, seen, wanted);
      if (seen < wanted) fail($sformatf("%s: %0d seen, at least %0d needed to reach the case", what, seen, wanted));
    endfunction

    task test_probe(string name);
      longint mshr_full, forwards;
      int shared_before;
      int crossing_before;
      if (!env.build.has_io || !env.build.has_counters) fail("the probes need the I/O port and the counters");
      probe_knobs();
      bring_up();
      env.make_pool(probe_lines, probe.lines, probe.sets_used < geom.sets ? probe.sets_used : geom.sets,
                    probe.banks_used < geom.banks ? probe.banks_used : geom.banks);
      fork
        probe_watch();
      join_none
      shared_before = model.stat_shared_uncached;
      crossing_before = model.stat_snoop_crossing;

      for (int round = 0; round < probe.rounds; round++) probe_round(round);
      env.wait_idle();

      // Reach
      bank_event(PEV_MSHR_FULL, mshr_full);
      bank_event(PEV_FORWARD, forwards);
      io.report();
      model.io_report();
      $display("PROBE %s: gangs %0d, I/O bursts %0d, maintenance operations %0d and flushes %0d, %0d core cycles without an RSP credit",
               name, probe_gangs, probe_io_sent, probe_mnt_done, probe_flushes, probe_credit_starved);
      if (io.reads_done + io.writes_done != probe_io_sent)
        fail($sformatf("%0d I/O bursts sent, %0d answered", probe_io_sent, io.reads_done + io.writes_done));
      expect_reach("cycles with the MSHRs full", mshr_full, probe.want_mshr_full);
      expect_reach("DataShared without another holder", model.stat_shared_uncached - shared_before, probe.want_merged);
      expect_reach("snoops crossing a WriteBack or Evict", model.stat_snoop_crossing - crossing_before,
                   probe.want_crossing);
      expect_reach("requests meeting a memory write of their line", probe_victim_meets, probe.want_victim_meet);
      expect_reach("requests meeting a snoop of their line", probe_snoop_meets, probe.want_snoop_meet);
      expect_reach("forwarded fills", forwards, probe.want_forward);
      expect_reach("I/O bursts", io.reads_done + io.writes_done, probe.want_io);
      expect_reach("maintenance operations", probe_mnt_done, probe.want_mnt);
      probe_no_errors();
      env.finish();
    endtask

    // No memory error is injected, so every error bit and count stays at zero
    task probe_no_errors();
      cl2_err_regs regs;
      read_errors(regs);
      if (regs.status[4:0] != 0 || regs.corrected != 0 || regs.uncorrectable != 0 || regs.bus != 0 || regs.protocol != 0)
        fail($sformatf("INT_STATUS %h, counts %0d corrected, %0d uncorrectable, %0d bus, %0d protocol", regs.status,
                       regs.corrected, regs.uncorrectable, regs.bus, regs.protocol));
    endtask

    // CHAINED REQUESTS MEETING THE EVICTION OF THEIR LINE
    // A target line is set up absent, dirty in the L2 only, modified in one
    // core or shared by two. Then four cores request it at random times
    // while the other cores miss on 18 fresh lines of the same set, so the
    // target is chosen as a victim with the requests chained on it. A
    // holder in M writes the line back at a random time of the race. A
    // round counts as met when a request for the target was open while the
    // target's memory write was open or while it was read from memory again.
    task test_probe_chain_evict();
      int rounds = arg("rounds", 32);
      int fillers_per_round = arg("fillers", 18);
      int met = 0;
      int refetched = 0;
      set_latency(30, 150);
      env.knobs.capacity = 16;
      env.knobs.max_outstanding = 8;
      env.knobs.ack_delay = 4;
      env.knobs.snoop_delay = 4;
      env.knobs.credit_delay = 2;
      env.knobs.evict_permille = 0;
      foreach (env.mems[p]) begin
        env.mems[p].aw_ready_pct = 50;
        env.mems[p].w_ready_pct = 60;
      end
      bring_up();
      for (int round = 0; round < rounds; round++) begin
        int bank = $urandom_range(geom.banks - 1);
        int set = $urandom_range(geom.sets - 1);
        int kind = round % 4;
        line_t target = fresh_line(bank, set);
        int cores[$];
        int holder;
        bit round_met = 0;
        bit round_refetched = 0;
        bit race_over = 0;
        longint fills_before;

        for (int c = 0; c < CL2_NCORE; c++) cores.push_back(c);
        cores.shuffle();
        holder = cores[0];

        // Setup
        case (kind)
          1: begin
            store(holder, target, 0);
            env.wait_idle();
            evict(holder, target);
          end
          2: store(holder, target, 1);
          3: begin
            load(holder, target);
            load(cores[1], target, 2);
          end
          default: ;
        endcase
        env.wait_idle();

        // Race
        fork
          begin
            // first four shuffled cores request the target, the others fill the set
            for (int i = 0; i < 4; i++) begin
              automatic int core = cores[i];
              automatic int delay = $urandom_range(300);
              automatic bit write = $urandom_range(1);
              fork
                begin
                  env.wait_cycles(delay);
                  if (core == holder && kind == 2 && $urandom_range(1)) evict(core, target);
                  else if (write) store(core, target, $urandom_range(WORDS - 1));
                  else load(core, target, $urandom_range(WORDS - 1));
                end
              join_none
            end
            for (int i = 0; i < fillers_per_round; i++) begin
              automatic int core = cores[4 + i % 4];
              automatic line_t filler = fresh_line(bank, set);
              automatic int delay = $urandom_range(60);
              fork
                begin
                  env.wait_cycles(delay);
                  load(core, filler, $urandom_range(WORDS - 1));
                end
              join_none
            end
            env.wait_cycles(310);
            env.wait_idle();
            race_over = 1;
          end
          begin
            int reads_seen = 0;
            bit was_reading = 0;
            while (!race_over) begin
              bit open = 0;
              bit read_now = 0;
              bit refetch;
              env.wait_cycles(1);
              foreach (env.agents[c]) if (env.agents[c].busy.exists(target)) open = 1;
              foreach (env.mems[p]) begin
                foreach (env.mems[p].reads[i]) if (env.mems[p].reads[i].line == target) read_now = 1;
                if (env.mems[p].current != null && env.mems[p].current.line == target) read_now = 1;
              end
              if (read_now && !was_reading) reads_seen++;
              was_reading = read_now;
              // the first read of an absent target is its own fill
              refetch = read_now && reads_seen > (kind == 0 ? 1 : 0);
              if (refetch) round_refetched = 1;
              if (open && (write_open(target) || refetch)) round_met = 1;
            end
          end
        join
        met += round_met;
        refetched += round_refetched;
        evict_all();
        if (round % 8 == 7) env.check_inclusion($sformatf("after round %0d", round + 1));
      end
      $display("PROBE chain_evict %0d rounds, %0d with a request open on the target's eviction, %0d refetched", rounds,
               met, refetched);
      if (met < rounds / 4)
        fail($sformatf("only %0d of %0d rounds had a request open while its line was evicted", met, rounds));
      probe_no_errors();
      env.finish();
    endtask
