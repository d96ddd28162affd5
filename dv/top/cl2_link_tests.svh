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
