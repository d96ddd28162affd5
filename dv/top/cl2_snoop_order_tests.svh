    // SNOOP ORDER FOR A SLOWLY ANSWERING CORE
    // Core 5 holds lines in M and answers every snoop 300 cycles after it
    // arrives. While it owes the answer for A, the ReadUniques of X (core 0)
    // and B (core 6) decide snoops of core 5 that wait in the engine. In
    // every later round, once the requester of the line core 5 last answered
    // has its grant, another core asks for a line core 5 holds, so the new
    // snoop takes the MSHR just freed below B, and core 5 then takes back the
    // line it lost. Cores 3 and 7 pass two lines back and forth meanwhile, so
    // their snoops are sent from higher MSHRs while core 5 is busy. With
    // +others=0 core 5 owns a fresh line for every round instead, and no
    // other core is snooped.
    //
    // A rotation advanced only by core 5's own picks passes B at most once
    // for every table entry between A's entry and B's, so that many snoops of
    // core 5 decided after B may go first. A snoop counts as decided after B
    // when its request left REQ more than 7 cycles (REQ to P4) after the REQ
    // credit of B's request came back.
    typedef struct {
      longint cycle;
      int core;
      line_t line;
    } order_req_t;

    order_req_t order_reqs[$];

    task order_watch();
      forever begin
        @(negedge env.sys.clk);
        #3;
        if (!env.in_reset)
          foreach (env.agents[c])
            if (env.agents[c].vif.req_valid)
              order_reqs.push_back('{env.cycle, c, line_t'(env.agents[c].vif.req_addr >> 6)});
      end
    endtask

    // Last request for a line from a core other than the owner before a cycle, -1 for none
    function int order_cause(int owner, line_t la, longint until_cycle);
      for (int i = order_reqs.size() - 1; i >= 0; i--)
        if (order_reqs[i].cycle < until_cycle && order_reqs[i].core != owner && order_reqs[i].line == la) return i;
      return -1;
    endfunction

    // Last snoop sent to any core but the owner before a cycle, -1 for none
    function int order_last_other(int owner, longint until_cycle);
      int found = -1;
      foreach (overtake_events[i])
        if (overtake_events[i].kind == OVT_SNP && overtake_events[i].who != owner && overtake_events[i].cycle < until_cycle)
          found = i;
      return found;
    endfunction

    function int order_index(int event_index);
      return event_index < 0 ? -1 : int'(overtake_events[event_index].stag[5:0]);
    endfunction

    // ReadUnique sent and taken by the bank, with its REQ cycle and the event of its credit
    task automatic order_send(int core, line_t la, int limit, output longint sent, output int credit);
      cl2_l1_agent agent = env.agents[core];
      longint deadline = env.cycle + limit;
      store(core, la, 0);
      while (!(agent.busy.exists(la) && agent.busy[la].req_cycle >= 0) && env.cycle < deadline) next_cycle();
      if (!agent.busy.exists(la) || agent.busy[la].req_cycle < 0)
        fail($sformatf("core %0d %s by cycle %0d", core, pending_text(core, la), env.cycle));
      sent = agent.busy[la].req_cycle;
      do begin
        next_cycle();
        credit = overtake_find(OVT_REQ_CREDIT, core, '0, sent);
      end while (credit < 0 && env.cycle < deadline);
      if (credit < 0) fail($sformatf("no REQ credit for core %0d's request of cycle %0d by cycle %0d", core, sent, env.cycle));
    endtask

    // Next snoop of a core after a cycle
    task automatic order_next_snoop(int core, longint after, longint deadline, output int found);
      do begin
        next_cycle();
        found = -1;
        foreach (overtake_events[i])
          if (overtake_events[i].kind == OVT_SNP && overtake_events[i].who == core && overtake_events[i].cycle > after) begin
            found = i;
            break;
          end
      end while (found < 0 && env.cycle < deadline);
    endtask

    task test_snoop_order();
      int rounds = arg("rounds", 20);  // core 5 answers with traffic running
      int limit = arg("limit", 12000);  // cycles from the REQ of A
      int hold = arg("hold", 300);
      int others = arg("others", 1);  // 0: no passes and no lines taken back
      int bank = arg("bank", geom.banks - 1);
      int owner = 5, taker = 6, passer = 7, partner = 3;
      int requesters[4] = '{4, 0, 1, 2};
      line_t pool[$], passed[2], line_b;
      int holder[2];
      int asked_of[line_t];
      int snoop_a, snoop_b, answer_b, current, previous, credit_b, credit, next_pool, passes, round;
      int earlier, later, allowance, index_a, index_b, patterned, picks;
      longint base, sent, sent_b, threshold, due, deadline, loop_end, b_cut;
      bit done, b_seen;
      bit [31:0] protocol;
      string what, later_text;

      what = $sformatf("snoop order, %0d banks", geom.banks);
      overtake_owner = owner;
      set_latency(4, 30);
      env.knobs.capacity = others ? 12 : rounds + 8;
      fork
        overtake_watch();
        overtake_delay();
        order_watch();
      join_none
      bring_up();
      clear_errors();

      // Core 5 owns the pool and B, core 7 the passed lines
      repeat (others ? 4 : rounds + 2) pool.push_back(fresh_line(bank, pool.size() % geom.sets));
      line_b = fresh_line(bank, 1 % geom.sets);
      foreach (passed[i]) passed[i] = fresh_line(bank, (i + 2) % geom.sets);
      foreach (pool[i]) early_own(owner, pool[i], 0, 2000);
      early_own(owner, line_b, 0, 2000);
      foreach (passed[i]) begin
        early_own(passer, passed[i], 0, 2000);
        holder[i] = passer;
      end
      env.wait_idle();
      overtake_hold = hold;

      // A snoops core 5, then X and B are taken while its answer is owed
      early_request(requesters[0], pool[0], 0, 2000, base);
      asked_of[pool[0]] = requesters[0];
      order_next_snoop(owner, base, base + 1000, snoop_a);
      if (snoop_a < 0 || overtake_events[snoop_a].line != pool[0])
        fail($sformatf("%s: no snoop of A %h reached core %0d by cycle %0d", what, pool[0], owner, env.cycle));
      order_send(requesters[1], pool[1], 1000, sent, credit);
      asked_of[pool[1]] = requesters[1];
      order_send(taker, line_b, 1000, sent_b, credit_b);
      next_pool = 2;
      if (overtake_answer(owner, overtake_events[snoop_a].stag, overtake_events[snoop_a].cycle - 1) >= 0)
        fail($sformatf("%s: core %0d answered A before B's request was taken, the case was not set up", what, owner));
      threshold = overtake_events[credit_b].cycle + 7;
      $display("[%0d] ORDER setup: A %h snoop idx %0d at %0d, X %h REQ %0d, B %h REQ %0d credit %0d, count from REQ > %0d",
               env.cycle, pool[0], order_index(snoop_a), overtake_events[snoop_a].cycle, pool[1], sent, line_b, sent_b,
               overtake_events[credit_b].cycle, threshold);

      // Rounds, each ending when the next snoop reaches core 5
      current = snoop_a;
      previous = -1;
      for (round = 0; round < rounds && !b_seen && env.cycle < base + limit; round++) begin
        due = overtake_events[current].cycle + hold;

        // New snoop of core 5 into the freed MSHR, then core 5 takes its lost line back
        if (previous >= 0) begin
          line_t lost = overtake_events[previous].line;
          deadline = env.cycle + 1000;
          while (line_pending(asked_of[lost], lost) && env.cycle < deadline) next_cycle();
          if (line_pending(asked_of[lost], lost))
            fail($sformatf("%s: core %0d %s by cycle %0d", what, asked_of[lost], pending_text(asked_of[lost], lost),
                           env.cycle));
          repeat (10) next_cycle();
          if (round < rounds - 1) begin
            line_t la = pool[next_pool % pool.size()];
            int core = requesters[next_pool % 4];
            if (env.agents[owner].get_state(la) != MESI_M || line_pending(owner, la))
              fail($sformatf("%s: core %0d holds %h in %s in round %0d, M expected, the case was not set up", what,
                             owner, la, env.agents[owner].get_state(la).name(), round));
            order_send(core, la, 1000, sent, credit);
            asked_of[la] = core;
            next_pool++;
          end
          if (others) store(owner, lost, 0);
        end

        // Cores 3 and 7 pass their lines until core 5 is nearly free
        while (others && env.cycle < due - 40) begin
          int i = passes % 2;
          int next = holder[i] == passer ? partner : passer;
          store(next, passed[i], 0);
          wait_line(next, passed[i], env.cycle + 1000, done);
          if (!done) fail($sformatf("%s: core %0d %s by cycle %0d", what, next, pending_text(next, passed[i]), env.cycle));
          holder[i] = next;
          passes++;
        end

        previous = current;
        order_next_snoop(owner, overtake_events[current].cycle, due + 1000, current);
        if (current < 0) fail($sformatf("%s: no snoop reached core %0d by cycle %0d in round %0d", what, owner, env.cycle, round));
        b_seen = overtake_events[current].line == line_b;
      end
      loop_end = env.cycle;

      // No new traffic, B's snoop goes once nothing is ahead of it
      deadline = env.cycle + 8 * hold + 2000;
      while (env.cycle < deadline && line_pending(taker, line_b)) next_cycle();
      env.wait_idle();
      env.apb.read(REG_CNT_PROTO_ERR, protocol);
      if (protocol != 0) issue($sformatf("CNT_PROTO_ERR %0d, no protocol error expected", protocol));

      // Snoops of core 5 ahead of B's
      snoop_b = overtake_find(OVT_SNP, owner, line_b, base);
      answer_b = snoop_b < 0 ? -1 : overtake_answer(owner, overtake_events[snoop_b].stag, overtake_events[snoop_b].cycle - 1);
      b_cut = snoop_b < 0 ? env.cycle : overtake_events[snoop_b].cycle;
      later_text = "";
      foreach (overtake_events[i]) begin
        overtake_event_t e = overtake_events[i];
        if (e.kind == OVT_SNP && e.who == owner && e.cycle > overtake_events[snoop_a].cycle && e.cycle < b_cut) begin
          int cause = order_cause(owner, e.line, e.cycle);
          if (cause >= 0 && order_reqs[cause].cycle > threshold) begin
            later++;
            if (later <= 3)
              later_text = {later_text, $sformatf(" %h idx %0d REQ %0d sent %0d,", e.line, e.stag[5:0],
                                                  order_reqs[cause].cycle, e.cycle)};
          end else earlier++;
        end
      end
      index_a = order_index(snoop_a);
      index_b = order_index(snoop_b);
      allowance = index_b < 0 ? 0 : (index_b - index_a - 1 + 40) % 40;

      // One row per pick of core 5, from the port trace
      previous = snoop_a;
      foreach (overtake_events[i]) begin
        overtake_event_t e = overtake_events[i];
        if (e.kind == OVT_SNP && e.who == owner && e.cycle > overtake_events[snoop_a].cycle &&
            (snoop_b < 0 || e.cycle <= b_cut)) begin
          int freed = overtake_answer(owner, overtake_events[previous].stag, overtake_events[previous].cycle - 1);
          longint free_cycle = freed < 0 ? e.cycle : overtake_events[freed].cycle;
          int other = order_last_other(owner, e.cycle);
          string waiting = "";
          bit low_waiting = 0;
          int passer_snoops = 0, passer_low = 99, passer_high = -1;
          foreach (overtake_events[k])
            if (overtake_events[k].kind == OVT_SNP && overtake_events[k].who == passer &&
                overtake_events[k].cycle > overtake_events[previous].cycle && overtake_events[k].cycle < e.cycle) begin
              passer_snoops++;
              passer_low = passer_low < order_index(k) ? passer_low : order_index(k);
              passer_high = passer_high > order_index(k) ? passer_high : order_index(k);
            end
          foreach (pool[p]) begin
            int cause = order_cause(owner, pool[p], free_cycle);
            int sent_at = cause < 0 ? -1 : overtake_find(OVT_SNP, owner, pool[p], order_reqs[cause].cycle);
            if (cause >= 0 && (sent_at < 0 || overtake_events[sent_at].cycle > free_cycle)) begin
              waiting = {waiting, $sformatf(" %h idx %0d REQ %0d,", pool[p], order_index(sent_at), order_reqs[cause].cycle)};
              if (index_b >= 0 && sent_at >= 0 && order_index(sent_at) < index_b) low_waiting = 1;
            end
          end
          picks++;
          if (e.line != line_b && index_b >= 0 && order_index(other) > index_b && low_waiting &&
              overtake_events[other].cycle > overtake_events[previous].cycle)
            patterned++;
          $display("ORDER pick %0d: core %0d answered at %0d; since its last snoop core %0d snooped %0d times%s; last other snoop core %0d idx %0d at %0d; waiting%s B idx %0d; sent %s idx %0d at %0d",
                   picks, owner, free_cycle, passer, passer_snoops,
                   passer_snoops == 0 ? "" : $sformatf(" from idx %0d to %0d", passer_low, passer_high),
                   other < 0 ? -1 : overtake_events[other].who, order_index(other),
                   other < 0 ? -1 : overtake_events[other].cycle, waiting, index_b,
                   e.line == line_b ? "B" : $sformatf("%h", e.line), e.stag[5:0], e.cycle);
          previous = i;
        end
      end

      $display("[%0d] ORDER %s: %0d rounds to cycle %0d, %0d passes of cores 3 and 7; A idx %0d, B idx %0d, B REQ %0d credit %0d snoop %0d answer %0d, wait %0d cycles; core 5 snoops ahead of B: %0d decided earlier, %0d decided later (%0d allowed)%s; %0d of %0d picks after the pointer passed B with a lower entry waiting",
               env.cycle, what, round, loop_end, passes, index_a, index_b, sent_b, overtake_events[credit_b].cycle,
               overtake_cycle(snoop_b, 0), overtake_cycle(answer_b, 0),
               snoop_b < 0 ? -1 : overtake_events[snoop_b].cycle - overtake_events[credit_b].cycle, earlier, later,
               allowance, later_text, patterned, picks);

      // B served after its snoop
      if (snoop_b < 0) issue($sformatf("no snoop of B %h reached core %0d by cycle %0d", line_b, owner, env.cycle));
      else if (answer_b < 0) issue($sformatf("core %0d never answered the snoop of B %h", owner, line_b));
      if (line_pending(taker, line_b))
        issue($sformatf("core %0d %s by cycle %0d", taker, pending_text(taker, line_b), env.cycle));
      else if (last(taker, line_b).rsp_opcode != CL2_RSP_DATA_UNIQUE)
        issue($sformatf("core %0d ReadUnique %h got %s", taker, line_b,
                        cl2_ref_model::rsp_name(last(taker, line_b).rsp_opcode)));
      fail_on_issues(what);
      if (later > allowance)
        env.fail_at_end($sformatf("snoop of B to core %0d overtaken by %0d later snoops of core %0d, %0d allowed (A idx %0d, B idx %0d), B waited %0d cycles",
                                  owner, later, owner, allowance, index_a, index_b,
                                  overtake_events[snoop_b].cycle - overtake_events[credit_b].cycle));

      overtake_hold = 0;
      evict_all();
      env.finish();
    endtask
