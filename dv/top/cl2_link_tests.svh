    // SHARED STEPS
    string link_issues[$];

    // Wakes after the cycle loop has driven the ports of the new cycle
    task next_cycle();
      @(negedge env.sys.clk);
      #1;
    endtask

    function void issue(string message);
      $display("[%0d] ISSUE %s", env.cycle, message);
      link_issues.push_back(message);
    endfunction

    function void fail_on_issues(string what);
      string text = "";
      if (link_issues.size() == 0) return;
      foreach (link_issues[i]) text = {text, i == 0 ? "" : "; ", link_issues[i]};
      foreach (env.agents[c]) if (!env.agents[c].idle()) env.agents[c].dump();
      fail({what, ": ", text});
    endfunction

    function bit line_pending(int core, line_t la);
      cl2_l1_agent agent = env.agents[core];
      foreach (agent.ops[i]) if (agent.ops[i].line == la) return 1;
      return agent.busy.exists(la) || agent.releasing.exists(la);
    endfunction

    task automatic wait_line(int core, line_t la, longint deadline, output bit done);
      while (line_pending(core, la) && env.cycle < deadline) next_cycle();
      done = !line_pending(core, la);
    endtask

    function string pending_text(int core, line_t la);
      cl2_l1_agent agent = env.agents[core];
      if (agent.busy.exists(la)) begin
        cl2_l1_request entry = agent.busy[la];
        if (entry.req_cycle < 0)
          return $sformatf("%s %h not sent, %0d REQ credits", cl2_ref_model::req_name(entry.req.opcode), la,
                           agent.req_credits);
        return $sformatf("%s %h sent in cycle %0d, first beat %0d", cl2_ref_model::req_name(entry.req.opcode), la,
                         entry.req_cycle, entry.first_beat_cycle);
      end
      if (agent.releasing.exists(la)) return $sformatf("release of %h without its WbAck", la);
      return $sformatf("operation on %h not started", la);
    endfunction

    // FIRST CREDITS AT LINK-UP
    // Cores 1, 2 and 5 keep core_link_core_ready low after reset. Cores 1
    // and 2 raise it in cycle R + 4, and core 5 raises it late while the
    // others are busy. Each pulses every credit it offers in the cycle its
    // level rises: core 1 its one RSP credit, core 2 its one SNP credit and
    // core 5 one of each. Their ReadShareds must be answered, and a
    // ReadUnique of another core must get its snoop through to cores 2 and 5.
    function void raise_level(int core);
      env.core_ready[core] = 1;
      env.agents[core].vif.link_core_ready = 1;
      $display("[%0d] core %0d level raised", env.cycle, core);
    endfunction

    function void first_credits(int core, bit rsp, bit snp);
      cl2_l1_agent agent = env.agents[core];
      if (rsp) begin
        agent.vif.rsp_credit = 1;
        agent.rsp_credits_at_l2++;
      end
      if (snp) begin
        agent.vif.snp_credit = 1;
        agent.snp_credits_at_l2++;
      end
      $display("[%0d] core %0d pulses its first%s%s credit", env.cycle, core, rsp ? " RSP" : "", snp ? " SNP" : "");
    endfunction

    task automatic snooped_by(int holder, int writer, line_t la, int limit, string reason);
      int earlier = snoops_to(la, holder);
      bit done;
      store(writer, la, 1);
      wait_line(writer, la, env.cycle + limit, done);
      if (!done)
        issue($sformatf("core %0d %s by cycle %0d, core %0d holds the line and got %0d snoops, %s", writer,
                        pending_text(writer, la), env.cycle, holder, snoops_to(la, holder) - earlier, reason));
      else if (env.agents[holder].get_state(la) != MESI_I || snoops_to(la, holder) == earlier)
        issue($sformatf("core %0d ReadUnique %h answered, core %0d still holds it %s after %0d snoops, %s", writer, la,
                        holder, env.agents[holder].get_state(la).name(), snoops_to(la, holder) - earlier, reason));
    endtask

    task test_link_first_credit();
      int late = arg("late", 300);
      int limit = arg("limit", 3000);
      int lag = arg("credit_lag", 0);  // 1 pulses the first credits a cycle after the level
      int busy_cores[5] = '{0, 3, 4, 6, 7};
      line_t rsp_line = fresh_line(0, 0);
      line_t snp_line = fresh_line(geom.banks - 1, 1 % geom.sets);
      line_t late_line = fresh_line(geom.banks / 2, 2 % geom.sets);
      line_t pool[$];
      longint ready_cycle, raised_early, raised_late = -1;
      string early_text, late_text;
      bit done;

      set_latency(4, 30);
      foreach (env.core_ready[c]) env.core_ready[c] = !(c inside {1, 2, 5});
      env.agents[1].rsp_unreturned = 0;
      env.agents[2].snp_unreturned = 0;
      env.agents[5].rsp_unreturned = 0;
      env.agents[5].snp_unreturned = 0;
      load(1, rsp_line);
      load(2, snp_line);
      load(5, late_line);
      env.make_pool(pool, 16, geom.sets, geom.banks, 1 << 16);
      foreach (busy_cores[i])
        for (int k = 0; k < 6; k++) begin
          line_t la = pool[$urandom_range(pool.size() - 1)];
          op_kind_t kind = $urandom_range(2) == 0 ? OP_STORE : OP_LOAD;
          env.agents[busy_cores[i]].push(l1_op(kind, la, $urandom_range(WORDS - 1)));
        end
      fork
        watch();
      join_none

      // Cycle R is the first with core_link_l2_ready high
      env.start();
      do next_cycle(); while (!env.agents[1].vif.link_l2_ready);
      ready_cycle = env.cycle;
      repeat (4) next_cycle();
      raise_level(1);
      raise_level(2);
      raised_early = env.cycle;
      early_text = $sformatf("its level rose in cycle %0d (R + 4)", raised_early);
      repeat (lag) next_cycle();
      first_credits(1, 1, 0);
      first_credits(2, 0, 1);
      fork
        begin
          while (env.cycle < ready_cycle + late) next_cycle();
          raise_level(5);
          raised_late = env.cycle;
          repeat (lag) next_cycle();
          first_credits(5, 1, 1);
        end
      join_none

      // RSP credit of the first cycle
      wait_line(1, rsp_line, raised_early + limit, done);
      if (!done)
        issue($sformatf("core 1 %s not answered by cycle %0d, its one RSP credit was pulsed in cycle %0d, %s",
                        pending_text(1, rsp_line), env.cycle, raised_early + lag, early_text));

      // SNP credit of the first cycle
      wait_line(2, snp_line, raised_early + limit, done);
      if (!done) issue($sformatf("core 2 %s not answered by cycle %0d", pending_text(2, snp_line), env.cycle));
      else
        snooped_by(2, 0, snp_line, limit,
                   $sformatf("its one SNP credit was pulsed in cycle %0d, %s", raised_early + lag, early_text));

      // Core raising its level late
      while (raised_late < 0 || env.cycle < raised_late + lag) next_cycle();
      late_text = $sformatf("its level rose in cycle %0d (R + %0d)", raised_late, raised_late - ready_cycle);
      wait_line(5, late_line, raised_late + limit, done);
      if (!done)
        issue($sformatf("core 5 %s not answered by cycle %0d, its one RSP credit was pulsed in cycle %0d, %s",
                        pending_text(5, late_line), env.cycle, raised_late + lag, late_text));
      else
        snooped_by(5, 3, late_line, limit,
                   $sformatf("its one SNP credit was pulsed in cycle %0d, %s", raised_late + lag, late_text));
      fail_on_issues("first credits at link-up");

      // Single-credit cores in random traffic
      foreach (env.agents[c])
        $display("core %0d first REQ credit at R + %0d", c, env.agents[c].first_req_credit_cycle - ready_cycle);
      env.random_traffic(pool, 60);
      env.wait_idle();
      env.finish();
    endtask

    // STRAY SNOOP RESPONSES
    // A core with no snoop outstanding sends SnpRespI. Its snoop tag names a
    // bank the build does not have, an entry of an existing bank that has
    // no snoop outstanding, or an entry whose snoop went to another core.
    // The L2 must drop it, return its SRSP credit and change no state, log
    // no protocol error, and then serve a WriteBack of that core and a
    // ReadUnique that snoops it.
    bit [7:0] stray_stag[CL2_NCORE][line_t];  // tag of the last snoop of a line to a core
    longint stray_sent[CL2_NCORE];  // last SnpRespI on SRSP
    bit [7:0] stray_sent_stag[CL2_NCORE];
    bit stray_held[CL2_NCORE][line_t];  // snoops kept unanswered

    task stray_watch();
      forever begin
        @(negedge env.sys.clk);
        #3;
        if (!env.in_reset)
          foreach (env.agents[c]) begin
            virtual cl2_core_if vif = env.agents[c].vif;
            if (vif.snp_valid) stray_stag[c][line_t'(vif.snp_addr)] = vif.snp_stag;
            if (vif.srsp_valid && vif.srsp_opcode == CL2_SRSP_INV) begin
              stray_sent[c] = env.cycle;
              stray_sent_stag[c] = vif.srsp_stag;
            end
          end
      end
    endtask

    // Keeps the held snoops unanswered. The agent takes a snoop just
    // before the clock edge and answers it at the next negative edge, so
    // its due cycle is moved at the edge in between.
    task stray_hold();
      forever begin
        @(posedge env.sys.clk);
        foreach (env.agents[c])
          foreach (env.agents[c].snoops[i])
            if (stray_held[c].exists(env.agents[c].snoops[i].line))
              env.agents[c].snoops[i].due = env.cycle + 1000000;
      end
    endtask

    function void stray_release();
      foreach (env.agents[c]) begin
        foreach (env.agents[c].snoops[i])
          if (stray_held[c].exists(env.agents[c].snoops[i].line)) env.agents[c].snoops[i].due = env.cycle;
        stray_held[c].delete();
      end
    endfunction

    // A ReadUnique of the writer whose snoop to the owner is held
    task automatic held_snoop(int owner, int writer, line_t la, int limit, output bit [7:0] stag);
      longint start;
      bit done;
      store(owner, la, 0);
      wait_line(owner, la, env.cycle + limit, done);
      if (!done) fail($sformatf("core %0d %s by cycle %0d", owner, pending_text(owner, la), env.cycle));
      stray_stag[owner].delete(la);
      stray_held[owner][la] = 1;
      store(writer, la, 1);
      start = env.cycle;
      while (!stray_stag[owner].exists(la) && env.cycle < start + limit) next_cycle();
      if (!stray_stag[owner].exists(la))
        fail($sformatf("ReadUnique of %h by core %0d sent no snoop to core %0d", la, writer, owner));
      stag = stray_stag[owner][la];
    endtask

    function void check_granted(int owner, int writer, line_t la, int earlier, bit done, string what);
      if (!done) issue($sformatf("%s: core %0d %s by cycle %0d", what, writer, pending_text(writer, la), env.cycle));
      else if (snoops_to(la, owner) - earlier != 1)
        issue($sformatf("%s: %0d snoops of %h to core %0d for one ReadUnique", what, snoops_to(la, owner) - earlier,
                        la, owner));
    endfunction

    task automatic send_stray(int core, line_t la, bit [7:0] stag, int limit, string what);
      cl2_l1_agent agent = env.agents[core];
      cl2_srsp_message message = new();
      longint start = env.cycle;
      message.opcode = CL2_SRSP_INV;
      message.line = la;
      message.stag = stag;
      if (!arg("stray_send", 1)) begin
        $display("[%0d] %s: SnpRespI of core %0d left out", env.cycle, what, core);
        return;
      end
      stray_sent[core] = -1;
      agent.srsp_queue.push_back(message);
      while (stray_sent[core] < 0 && env.cycle < start + limit) next_cycle();
      if (stray_sent[core] < 0) fail($sformatf("%s: SnpRespI never left core %0d", what, core));
      if (stray_sent_stag[core] != stag)
        fail($sformatf("%s: SnpRespI left with tag %h, %h expected", what, stray_sent_stag[core], stag));
      $display("[%0d] %s: core %0d sent SnpRespI %h tag %h", stray_sent[core], what, core, la, stag);
      while (agent.srsp_credits < CL2_SRSP_CREDITS && env.cycle < stray_sent[core] + limit) next_cycle();
      if (agent.srsp_credits < CL2_SRSP_CREDITS)
        issue($sformatf("%s: SRSP credit of the SnpRespI of cycle %0d not returned by cycle %0d, core %0d holds %0d",
                        what, stray_sent[core], env.cycle, core, agent.srsp_credits));
    endtask

    // Everything after the stray response
    task automatic stray_after(int core, int other, int bank, int limit, string what);
      line_t written = fresh_line(bank, 1 % geom.sets);
      line_t snooped = fresh_line(bank, 2 % geom.sets);
      bit [31:0] protocol, status;
      bit done;

      // ReadUnique, store and WriteBack
      store(core, written, $urandom_range(WORDS - 1));
      evict(core, written);
      wait_line(core, written, env.cycle + limit, done);
      if (!done) issue($sformatf("%s: core %0d %s by cycle %0d", what, core, pending_text(core, written), env.cycle));

      // ReadUnique of another core that snoops this one
      if (done) begin
        load(core, snooped);
        wait_line(core, snooped, env.cycle + limit, done);
        if (!done) issue($sformatf("%s: core %0d %s by cycle %0d", what, core, pending_text(core, snooped), env.cycle));
        else snooped_by(core, other, snooped, limit, $sformatf("after %s", what));
      end

      // No protocol error
      env.apb.read(REG_CNT_PROTO_ERR, protocol);
      env.apb.read(REG_INT_STATUS, status);
      if (protocol != 0 || status[4])
        issue($sformatf("%s: CNT_PROTO_ERR %0d, INT_STATUS %h, no protocol error expected", what, protocol, status));
      fail_on_issues(what);
      env.check_inclusion(what);
      evict_all();
    endtask

    task test_stray_snp_resp();
      string cases = "all";
      int limit = arg("limit", 2000);
      int round = 0;
      line_t pool[$];
      void'($value$plusargs("stray=%s", cases));
      set_latency(4, 30);
      bring_up();
      fork
        stray_watch();
        stray_hold();
      join_none
      clear_errors();

      // Tag of a bank the build does not have
      if (cases inside {"all", "missing"})
        for (int field = geom.banks; field < 4; field++) begin
          int core = (3 + round) % CL2_NCORE;
          int other = (core + 4) % CL2_NCORE;
          line_t la = fresh_line(0, 0);
          string what = $sformatf("tag bank field %0d in a %0d-bank build", field, geom.banks);
          send_stray(core, la, {2'(field), 6'h3C}, limit, what);
          stray_after(core, other, round % geom.banks, limit, what);
          round++;
        end

      // Entry of an existing bank with no snoop outstanding, one that
      // snooped a moment ago and one that names no entry
      if (cases inside {"all", "idle"})
        for (int bank = 0; bank < geom.banks; bank++) begin
          int owner = (bank + round) % CL2_NCORE;
          int reader = (owner + 1) % CL2_NCORE;
          int core = (owner + 2) % CL2_NCORE;
          line_t la = fresh_line(bank, round % geom.sets);
          bit [7:0] stag;
          string what;
          store(owner, la, 0);
          env.wait_idle();
          stray_stag[owner].delete(la);
          load(reader, la, 1);
          env.wait_idle();
          if (!stray_stag[owner].exists(la))
            fail($sformatf("core %0d read %h without a snoop to core %0d", reader, la, owner));
          stag = stray_stag[owner][la];
          what = $sformatf("tag %h of the finished snoop of %h to core %0d", stag, la, owner);
          send_stray(core, la, stag, limit, what);
          stray_after(core, reader, bank, limit, what);
          what = $sformatf("tag %h of bank %0d, an index with no entry", {2'(bank), 6'd60}, bank);
          send_stray(core, la, {2'(bank), 6'd60}, limit, what);
          stray_after(core, reader, bank, limit, what);
          round++;
        end

      // Entry whose snoop to another core is outstanding, sent by a core
      // that has no snoop outstanding and by one whose own snoop from
      // another entry of the bank is held
      if (cases inside {"all", "snooping"})
        for (int bank = 0; bank < geom.banks; bank++)
          for (int busy = 0; busy < 2; busy++) begin
            int owner = (bank + round) % CL2_NCORE;
            int writer = (owner + 3) % CL2_NCORE;
            int core = (owner + 5) % CL2_NCORE;
            int other = (owner + 6) % CL2_NCORE;
            line_t la = fresh_line(bank, round % geom.sets);
            line_t own_line = fresh_line(bank, (round + 1) % geom.sets);
            int earlier = snoops_to(la, owner);
            int own_earlier = snoops_to(own_line, core);
            bit [7:0] stag, own_stag;
            bit done;
            string what;
            if (busy) held_snoop(core, other, own_line, limit, own_stag);
            held_snoop(owner, writer, la, limit, stag);
            what = $sformatf("tag %h of the snoop of %h to core %0d, held unanswered", stag, la, owner);
            if (busy) what = {what, $sformatf(", core %0d waiting to answer tag %h", core, own_stag)};
            send_stray(core, la, stag, limit, what);
            repeat (40) next_cycle();
            if (!line_pending(writer, la))
              issue($sformatf("%s: core %0d granted before core %0d answered", what, writer, owner));
            if (busy && !line_pending(other, own_line))
              issue($sformatf("%s: core %0d granted before core %0d answered", what, other, core));
            stray_release();
            wait_line(writer, la, env.cycle + limit, done);
            check_granted(owner, writer, la, earlier, done, what);
            if (busy) begin
              wait_line(other, own_line, env.cycle + limit, done);
              check_granted(core, other, own_line, own_earlier, done, what);
            end
            stray_after(core, writer, bank, limit, what);
            round++;
          end

      env.make_pool(pool, 24, geom.sets, geom.banks, 1 << 16);
      env.random_traffic(pool, 40);
      env.wait_idle();
      env.finish();
    endtask

    // SNOOP RESPONSES AHEAD OF THEIR SNOOP
    // The owner of a line sends a snoop response with the tag of the snoop
    // that the requester's request will bring, before that snoop reaches its
    // port. The response answers no snoop and must be dropped with its
    // credit returned, and the owner's own answer to the snoop decides the
    // line. A response in the cycle the snoop is sent answers that snoop.
    // Cases, chosen with +early:
    //   report    SnpRespI 8 cycles ahead, SNP credits flowing
    //   one       SnpRespI one cycle ahead
    //   same      SnpRespIData in the snoop's own cycle, taken as the answer
    //   behind    SnpRespI one cycle ahead, right behind a WriteBack
    //   behind_e  SnpRespSData with random data for a line in E, right behind
    //             a WriteBack, then a third core's ReadShared
    // Except in the report case the test hands out the owner's SNP credits,
    // so the snoop waits in the L2 and leaves in a cycle the test chooses.
    int early_owner = -1;  // core watched
    bit early_hold;  // its SNP credits go out only as pulses
    int early_held;  // credits it owes the L2
    longint early_pulse_at = -1;
    longint early_pulsed = -1;
    longint early_snp_cycle[line_t];  // last snoop of a line to the owner
    bit [7:0] early_snp_stag[line_t];
    int early_messages;  // SRSP messages of the owner
    bit early_second_beat;
    longint early_credits[$];  // cycles of the owner's SRSP credits
    cl2_srsp_message early_message;
    int early_index = -1;  // its number among the owner's messages
    longint early_sent = -1;
    bit early_answers;  // the early message answers the snoop of its line

    task early_gate();
      forever begin
        @(negedge env.sys.clk);
        #2;
        if (early_owner >= 0 && !env.in_reset) begin
          cl2_l1_agent agent = env.agents[early_owner];
          virtual cl2_core_if vif = agent.vif;
          if (early_hold && vif.snp_credit) begin
            vif.snp_credit = 0;
            agent.snp_credits_at_l2--;
            early_held++;
          end else if (!early_hold && !vif.snp_credit && early_held > 0) begin
            vif.snp_credit = 1;
            agent.snp_credits_at_l2++;
            early_held--;
          end
          if (early_hold && early_pulse_at == env.cycle) begin
            if (early_held == 0) fail($sformatf("core %0d has no SNP credit to pulse", early_owner));
            vif.snp_credit = 1;
            agent.snp_credits_at_l2++;
            early_held--;
            early_pulsed = env.cycle;
          end
        end
      end
    endtask

    task early_watch();
      forever begin
        @(negedge env.sys.clk);
        #3;
        if (early_owner >= 0 && !env.in_reset) begin
          virtual cl2_core_if vif = env.agents[early_owner].vif;
          if (vif.snp_valid) begin
            early_snp_cycle[line_t'(vif.snp_addr)] = env.cycle;
            early_snp_stag[line_t'(vif.snp_addr)] = vif.snp_stag;
          end
          if (vif.srsp_valid && early_second_beat) early_second_beat = 0;
          else if (vif.srsp_valid) begin
            early_messages++;
            early_second_beat = !vif.srsp_last;
            if (early_message != null && early_index < 0 && vif.srsp_opcode == early_message.opcode &&
                line_t'(vif.srsp_addr) == early_message.line && vif.srsp_stag == early_message.stag) begin
              early_index = early_messages;
              early_sent = env.cycle;
              $display("[%0d] EARLY core %0d sends opcode %0d for %h with tag %h", env.cycle, early_owner,
                       early_message.opcode, early_message.line, early_message.stag);
            end
          end
          if (vif.srsp_credit) early_credits.push_back(env.cycle);
        end
      end
    endtask

    // The agent takes a snoop just before the clock edge and answers it at
    // the next negative edge. A snoop that the early message answers is
    // taken away at the edge in between, and the owner moves to I.
    task early_take();
      forever begin
        @(posedge env.sys.clk);
        if (early_answers) begin
          cl2_l1_agent agent = env.agents[early_owner];
          foreach (agent.snoops[i])
            if (agent.snoops[i].line == early_message.line) begin
              cl2_snoop snoop = agent.snoops[i];
              agent.snoops.delete(i);
              model.snoop_answer(early_owner, snoop.opcode, early_message.opcode, snoop.line, early_message.data);
              agent.set_state(snoop.line, MESI_I);
              agent.snp_return.push_back(env.cycle);
              early_answers = 0;
              break;
            end
        end
      end
    endtask

    task automatic early_own(int core, line_t la, bit shared, int limit);
      bit done;
      if (shared) load(core, la, 0);
      else store(core, la, WORDS - 1);
      wait_line(core, la, env.cycle + limit, done);
      if (!done) fail($sformatf("core %0d %s by cycle %0d", core, pending_text(core, la), env.cycle));
      if (env.agents[core].get_state(la) != (shared ? MESI_E : MESI_M))
        fail($sformatf("core %0d holds %h in %s, %s expected", core, la, env.agents[core].get_state(la).name(),
                       shared ? "E" : "M"));
    endtask

    // Request that snoops the owner, with the cycle it left on REQ
    task automatic early_request(int core, line_t la, bit shared, int limit, output longint sent);
      cl2_l1_agent agent = env.agents[core];
      longint start;
      env.wait_idle();
      next_cycle();
      start = env.cycle;
      if (shared) load(core, la, 0);
      else store(core, la, 0);
      while (!(agent.busy.exists(la) && agent.busy[la].req_cycle >= 0) && env.cycle < start + limit) next_cycle();
      if (!agent.busy.exists(la)) fail($sformatf("core %0d %s %h done or never started by cycle %0d", core,
                                                 shared ? "ReadShared" : "ReadUnique", la, env.cycle));
      if (agent.busy[la].req_cycle < 0) fail($sformatf("core %0d %s", core, pending_text(core, la)));
      sent = agent.busy[la].req_cycle;
    endtask

    task automatic early_snoop_seen(int owner, line_t la, longint deadline);
      while (!early_snp_cycle.exists(la) && env.cycle < deadline) next_cycle();
      if (!early_snp_cycle.exists(la))
        fail($sformatf("no snoop of %h reached core %0d by cycle %0d", la, owner, env.cycle));
    endtask

    task test_early_snp_resp();
      string kind = "report";
      int limit = arg("limit", 2000);
      int hold = arg("hold", 100);  // cycles a snoop waits for its credit
      int owner = arg("owner", 1);
      int requester = arg("requester", 5);
      int reader = arg("reader", 0);
      int bank = arg("bank", geom.banks - 1);
      int written_bank = arg("written_bank", bank);  // of the WriteBack ahead
      int gap, lead, delay, earlier;
      bit shared, behind, gated, done;
      line_t learned, la, written;
      line_data_t owner_data;
      bit [7:0] stag;
      longint sent, base, due, planned, snooped, credit;
      string start, opname, what;
      cl2_l1_request result;
      line_t pool[$];

      void'($value$plusargs("early=%s", kind));
      if (!(kind inside {"report", "one", "same", "behind", "behind_e"})) fail({"unknown case ", kind});
      shared = kind == "behind_e";
      behind = kind inside {"behind", "behind_e"};
      gated = kind != "report";
      gap = arg("gap", kind == "report" ? 8 : kind == "same" ? 0 : 1);
      lead = behind ? 3 : 1;
      early_owner = owner;
      early_hold = gated;
      set_latency(4, 30);
      fork
        early_gate();
        early_watch();
        early_take();
      join_none
      bring_up();
      clear_errors();

      // Tag and timing of the snoop from the same requests on another line
      learned = fresh_line(bank, 0);
      early_own(owner, learned, shared, limit);
      early_request(requester, learned, shared, limit, sent);
      if (gated) begin
        while (env.cycle < sent + hold) next_cycle();
        early_pulse_at = env.cycle;
      end
      early_snoop_seen(owner, learned, env.cycle + limit);
      stag = early_snp_stag[learned];
      delay = int'(early_snp_cycle[learned] - (gated ? early_pulsed : sent));
      wait_line(requester, learned, env.cycle + limit, done);
      if (!done) fail($sformatf("core %0d %s by cycle %0d", requester, pending_text(requester, learned), env.cycle));
      start = gated ? "credit pulse" : "request";
      $display("[%0d] EARLY snoop of %h to core %0d: tag %h, %0d cycles after the %s", env.cycle, learned, owner, stag,
               delay, start);

      // Owner and request
      la = fresh_line(bank, 1 % geom.sets);
      written = fresh_line(written_bank, 2 % geom.sets);
      early_own(owner, la, shared, limit);
      if (behind) early_own(owner, written, 0, limit);
      owner_data = env.agents[owner].contents[la];
      earlier = snoops_to(la, owner);
      early_request(requester, la, shared, limit, sent);

      // Early message and the snoop's credit
      early_message = new();
      early_message.line = la;
      early_message.stag = stag;
      case (kind)
        "same": begin
          early_message.opcode = CL2_SRSP_INV_DATA;
          early_message.data = owner_data;
        end
        "behind_e": begin
          early_message.opcode = CL2_SRSP_SHARED_DATA;
          for (int w = 0; w < WORDS; w++) early_message.data[w*64+:64] = {$urandom(), $urandom()};
        end
        default: early_message.opcode = CL2_SRSP_INV;
      endcase
      opname = early_message.opcode == CL2_SRSP_INV ? "SnpRespI" :
          early_message.opcode == CL2_SRSP_INV_DATA ? "SnpRespIData" : "SnpRespSData";
      if (gated) begin
        base = env.cycle > sent + hold ? env.cycle : sent + hold;
        due = base + (lead > delay - gap ? lead : delay - gap);
        early_pulse_at = due + gap - delay;
      end else begin
        due = sent + delay - gap;
        if (due - lead <= env.cycle)
          fail($sformatf("snoop of %h expected in cycle %0d, too soon for a response %0d cycles ahead", la,
                         sent + delay, gap));
      end
      while (env.cycle < due - lead) next_cycle();
      early_answers = kind == "same";
      if (behind) env.agents[owner].release_line(written);
      env.agents[owner].srsp_queue.push_back(early_message);
      what = $sformatf("%s of core %0d for %h with tag %h", opname, owner, la, early_message.stag);

      // Timing as planned
      early_snoop_seen(owner, la, due + limit);
      snooped = early_snp_cycle[la];
      if (early_index < 0) fail($sformatf("%s never left the core", what));
      if (early_snp_stag[la] != early_message.stag)
        fail($sformatf("%s: the snoop came with tag %h in cycle %0d, the case was not tested", what, early_snp_stag[la],
                       snooped));
      planned = gated ? due + gap : sent + delay;
      if (early_sent != due || (gated ? snooped != planned : snooped <= early_sent))
        fail($sformatf("%s left in cycle %0d and the snoop came in cycle %0d, planned %0d and %0d", what, early_sent,
                       snooped, due, planned));
      what = $sformatf("%s sent in cycle %0d, snoop in cycle %0d", what, early_sent, snooped);

      // Requester served by the owner's answer
      wait_line(requester, la, snooped + limit, done);
      if (!done)
        fail($sformatf("%s: core %0d %s by cycle %0d", what, requester, pending_text(requester, la), env.cycle));
      result = last(requester, la);
      if (result.rsp_opcode != (shared ? CL2_RSP_DATA_SHARED : CL2_RSP_DATA_UNIQUE) ||
          result.rsp_status != CL2_STATUS_OKAY)
        issue($sformatf("%s: core %0d got %s status %0d", what, requester, cl2_ref_model::rsp_name(result.rsp_opcode),
                        result.rsp_status));
      else if (env.agents[requester].contents[la][CL2_LINE_W-1:64] != owner_data[CL2_LINE_W-1:64])
        issue($sformatf("%s: core %0d got %h, core %0d held %h", what, requester, env.agents[requester].contents[la],
                        owner, owner_data));
      if (snoops_to(la, owner) - earlier != 1)
        issue($sformatf("%s: %0d snoops of %h to core %0d", what, snoops_to(la, owner) - earlier, la, owner));
      if (shared ? env.agents[requester].get_state(la) != MESI_S || env.agents[owner].get_state(la) == MESI_M ||
                   env.agents[owner].get_state(la) == MESI_E :
                   env.agents[requester].get_state(la) != MESI_M || env.agents[owner].get_state(la) != MESI_I)
        issue($sformatf("%s: core %0d holds %s, core %0d holds %s", what, requester,
                        env.agents[requester].get_state(la).name(), owner, env.agents[owner].get_state(la).name()));
      if (!shared && model.owners(la) != 1) issue($sformatf("%s: %0d owners of %h", what, model.owners(la), la));

      // Credit of the early message
      while (early_credits.size() < early_index + CL2_SRSP_CREDITS && env.cycle < snooped + limit) next_cycle();
      if (early_credits.size() < early_index + CL2_SRSP_CREDITS)
        fail($sformatf("%s: its SRSP credit not returned by cycle %0d", what, env.cycle));
      credit = early_credits[early_index+CL2_SRSP_CREDITS-1];
      if (behind && credit <= snooped)
        fail($sformatf("%s: its credit came back in cycle %0d, so it did not wait in the port past the snoop", what,
                       credit));
      $display("[%0d] EARLY %s, credit back in cycle %0d, core %0d granted", env.cycle, what, credit, requester);

      // ReadShared of a third core
      if (shared) begin
        load(reader, la, 0);
        wait_line(reader, la, env.cycle + limit, done);
        if (!done) fail($sformatf("%s: core %0d %s by cycle %0d", what, reader, pending_text(reader, la), env.cycle));
        result = last(reader, la);
        if (result.rsp_status != CL2_STATUS_OKAY || env.agents[reader].contents[la] != owner_data)
          issue($sformatf("%s: core %0d ReadShared got %s status %0d data %h, %h expected", what, reader,
                          cl2_ref_model::rsp_name(result.rsp_opcode), result.rsp_status,
                          env.agents[reader].contents[la], owner_data));
      end
      fail_on_issues(what);

      // Owner and port afterwards, SNP credits flowing
      early_hold = 0;
      stray_after(owner, requester, bank, limit, what);
      env.make_pool(pool, 24, geom.sets, geom.banks, 1 << 16);
      env.random_traffic(pool, 40);
      env.wait_idle();
      env.finish();
    endtask

    // APB READS WITH PWDATA CHANGING
    // PWDATA carries nothing in a read, so a read whose PWDATA differs
    // between its setup and access phases, with PSTRB low, is legal.
    task automatic apb_read_moving(bit [11:0] addr, bit [31:0] setup_data, bit [31:0] access_data,
                                   output bit [31:0] rdata, output bit slverr);
      virtual cl2_apb_if vif = env.apb.vif;
      bit ready;
      int waits = 0;
      @(negedge vif.clk);
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = 0;
      vif.paddr = addr;
      vif.pwdata = setup_data;
      vif.pstrb = 4'h0;
      vif.pprot = 0;
      @(negedge vif.clk);
      vif.penable = 1;
      vif.pwdata = access_data;
      do begin
        #4;
        ready = vif.pready;
        rdata = vif.prdata;
        slverr = vif.pslverr;
        if (!ready && ++waits > 2) fail($sformatf("APB read %h: PREADY low for %0d cycles", addr, waits));
        @(negedge vif.clk);
      end while (!ready);
      vif.psel = 0;
      vif.penable = 0;
    endtask

    task test_apb_read_pwdata();
      bit [11:0] addr[4] = '{REG_ID, REG_VERSION, REG_BUILD, REG_STATUS};
      bit [31:0] expected[4];
      bit [31:0] setup_data[4] = '{32'h0000_0000, 32'hFFFF_FFFF, 32'hA5A5_A5A5, $urandom()};
      bit [31:0] access_data[4] = '{32'hFFFF_FFFF, 32'h0000_0000, 32'h5A5A_5A5A, $urandom()};
      bit [31:0] value;
      bit slverr;
      bit same = arg("pwdata_same", 0);

      expected[0] = 32'h434C3200;
      expected[1] = 32'h00010000;
      expected[2] = 32'(geom.banks) | 32'($clog2(geom.sets)) << 4 | 32'(env.build.has_prefetch) << 8 |
          32'(env.build.has_atomics) << 9 | 32'(env.build.has_io) << 10 | 32'(env.build.has_ecc) << 11 |
          32'(env.build.has_counters) << 12;
      expected[3] = 32'h1;
      env.start();
      do env.apb.read(REG_STATUS, value); while (!value[0]);

      foreach (addr[a])
        foreach (setup_data[d]) begin
          if (same) access_data[d] = setup_data[d];
          apb_read_moving(addr[a], setup_data[d], access_data[d], value, slverr);
          $display("[%0d] APB read %h with PWDATA %h then %h: %h, PSLVERR %0d", env.cycle, addr[a], setup_data[d],
                   access_data[d], value, slverr);
          if (slverr || value != expected[a])
            fail($sformatf("APB read %h with PWDATA %h then %h returned %h PSLVERR %0d, %h expected", addr[a],
                           setup_data[d], access_data[d], value, slverr, expected[a]));
        end
      env.apb.read(REG_ID, value);
      if (value != expected[0]) fail($sformatf("ID %h after the reads", value));
      env.wait_credits();
      env.finish(0);
    endtask
