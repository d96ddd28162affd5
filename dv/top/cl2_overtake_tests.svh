    // SNOOPS OVERTAKEN BY A WRITEBACK OR EVICT
    // Core 5 holds lines A and B of one bank and answers every snoop 300
    // cycles after it arrives. Core 4's ReadUnique of A snoops it, and while
    // that answer is owed the bank decides a snoop of B to core 5 and has to
    // hold it. Core 5 then writes back or evicts B. The held snoop must still
    // come, once and after the answer for A, and core 5 answers it SnpRespI.
    // Cases, chosen with +overtake:
    //   mshr_wb       core 6 ReadUnique B, core 5 WriteBack B
    //   mshr_evict    the same with B in E and an Evict
    //   mshr_shared   core 6 ReadShared B (SnpShared), core 5 WriteBack B
    //   victim_wb     core 7 misses in B's set with every mask at way 0, so
    //                 B is evicted and back-invalidated, core 5 WriteBack B
    //   victim_evict  the same with B in E and an Evict
    typedef enum {
      OVT_SNP,
      OVT_SRSP,  // first beat
      OVT_WB_ACK,
      OVT_REQ_CREDIT,
      OVT_AR,
      OVT_AW
    } overtake_kind_t;

    typedef struct {
      longint cycle;
      overtake_kind_t kind;
      int who;  // core, or memory port for AR and AW
      bit [2:0] opcode;
      line_t line;
      bit [7:0] stag;
      bit [5:0] txn;
    } overtake_event_t;

    overtake_event_t overtake_events[$];
    int overtake_owner = 5;
    int overtake_hold;  // cycles from a snoop of the owner to its answer, 0 for none
    cl2_snoop overtake_held[$];

    task overtake_watch();
      bit second[CL2_NCORE];
      forever begin
        @(negedge env.sys.clk);
        #3;
        if (!env.in_reset) begin
          foreach (env.agents[c]) begin
            virtual cl2_core_if vif = env.agents[c].vif;
            if (vif.snp_valid)
              overtake_events.push_back('{env.cycle, OVT_SNP, c, 3'(vif.snp_opcode), line_t'(vif.snp_addr),
                                          vif.snp_stag, 6'd0});
            if (vif.srsp_valid && !second[c])
              overtake_events.push_back('{env.cycle, OVT_SRSP, c, vif.srsp_opcode, line_t'(vif.srsp_addr),
                                          vif.srsp_stag, vif.srsp_txn});
            if (vif.srsp_valid) second[c] = !vif.srsp_last;
            if (vif.rsp_valid && vif.rsp_opcode == CL2_RSP_WB_ACK)
              overtake_events.push_back('{env.cycle, OVT_WB_ACK, c, vif.rsp_opcode, '0, 8'd0, vif.rsp_txn});
            if (vif.req_credit) overtake_events.push_back('{env.cycle, OVT_REQ_CREDIT, c, 3'd0, '0, 8'd0, 6'd0});
          end
          foreach (env.mems[p]) begin
            virtual cl2_axi_if vif = env.mems[p].vif;
            if (vif.arvalid && vif.arready)
              overtake_events.push_back('{env.cycle, OVT_AR, p, 3'd0, line_t'(vif.araddr >> 6), 8'd0, 6'd0});
            if (vif.awvalid && vif.awready)
              overtake_events.push_back('{env.cycle, OVT_AW, p, 3'd0, line_t'(vif.awaddr >> 6), 8'd0, 6'd0});
          end
        end
      end
    endtask

    // The agent takes a snoop just before the clock edge and answers it at
    // the next negative edge, so the due cycle of a new snoop is moved at
    // the edge in between.
    task overtake_delay();
      forever begin
        @(posedge env.sys.clk);
        if (overtake_hold > 0) begin
          cl2_l1_agent agent = env.agents[overtake_owner];
          foreach (agent.snoops[i]) begin
            bit known = 0;
            foreach (overtake_held[k]) if (overtake_held[k] == agent.snoops[i]) known = 1;
            if (!known) begin
              agent.snoops[i].due = env.cycle + overtake_hold;
              overtake_held.push_back(agent.snoops[i]);
            end
          end
          for (int k = overtake_held.size() - 1; k >= 0; k--) begin
            bit open = 0;
            foreach (agent.snoops[i]) if (agent.snoops[i] == overtake_held[k]) open = 1;
            if (!open) overtake_held.delete(k);
          end
        end
      end
    endtask

    // First event of a kind at a core (or port) for a line after a cycle, -1 for none
    function int overtake_find(overtake_kind_t kind, int who, line_t la, longint after, int opcode = -1);
      foreach (overtake_events[i]) begin
        overtake_event_t e = overtake_events[i];
        if (e.kind == kind && e.who == who && e.cycle > after && (opcode < 0 || e.opcode == 3'(opcode)) &&
            (kind inside {OVT_WB_ACK, OVT_REQ_CREDIT} || e.line == la))
          return i;
      end
      return -1;
    endfunction

    function int overtake_count(overtake_kind_t kind, int who, line_t la, longint after);
      int count = 0;
      foreach (overtake_events[i])
        if (overtake_events[i].kind == kind && overtake_events[i].who == who && overtake_events[i].line == la &&
            overtake_events[i].cycle > after)
          count++;
      return count;
    endfunction

    function int overtake_answer(int core, bit [7:0] stag, longint after);
      foreach (overtake_events[i])
        if (overtake_events[i].kind == OVT_SRSP && overtake_events[i].who == core && overtake_events[i].cycle > after &&
            overtake_events[i].stag == stag &&
            !(overtake_events[i].opcode inside {CL2_SRSP_WRITEBACK, CL2_SRSP_EVICT}))
          return i;
      return -1;
    endfunction

    function int overtake_wb_ack(int core, bit [5:0] txn, longint after);
      foreach (overtake_events[i])
        if (overtake_events[i].kind == OVT_WB_ACK && overtake_events[i].who == core &&
            overtake_events[i].cycle > after && overtake_events[i].txn == txn)
          return i;
      return -1;
    endfunction

    function longint overtake_cycle(int index, longint base);
      return index < 0 ? -1 : overtake_events[index].cycle - base;
    endfunction

    function string overtake_snp_name(bit opcode);
      if (opcode == CL2_SNP_INVALIDATE) return "SnpInvalidate";
      return "SnpShared";
    endfunction

    function string overtake_srsp_name(bit [2:0] opcode);
      string names[6] = '{"SnpRespI", "SnpRespS", "SnpRespIData", "SnpRespSData", "WriteBack", "Evict"};
      return opcode < 6 ? names[opcode] : $sformatf("opcode %0d", opcode);
    endfunction

    task test_overtaken_snp();
      string kind = "mshr_wb";
      int limit = arg("limit", 3000);
      int bank = arg("bank", geom.banks - 1);
      int request_at = arg("request_at", 10);  // cycles from core 4's REQ
      int release_at = arg("release_at", 110);
      int hold = arg("hold", 300);
      int owner = 5, writer = 4, taker = 6, misser = 7, reader = 2;
      int requester, snoop_a, answer_a, snoop_b, answer_b, released, wb_ack, credit, fill, victim_write, count_b;
      bit victim, clean, shared, done;
      line_t line_a, line_b, line_c, asked;
      line_data_t data_a, data_b;
      longint base, asked_sent, deadline, start;
      bit [5:0] release_txn;
      bit [31:0] protocol, status;
      cl2_l1_request result;
      string what, summary, release_name, grant_name;

      void'($value$plusargs("overtake=%s", kind));
      if (!(kind inside {"mshr_wb", "mshr_evict", "mshr_shared", "victim_wb", "victim_evict"}))
        fail({"unknown case ", kind});
      victim = kind inside {"victim_wb", "victim_evict"};
      clean = kind inside {"mshr_evict", "victim_evict"};
      shared = kind == "mshr_shared";
      requester = victim ? misser : taker;
      release_name = clean ? "Evict" : "WriteBack";
      grant_name = victim ? "C" : "B";
      what = $sformatf("%s, %0d banks", kind, geom.banks);
      overtake_owner = owner;
      set_latency(4, 30);
      fork
        overtake_watch();
        overtake_delay();
      join_none
      bring_up();
      clear_errors();
      if (victim) env.write_masks(16'h0001);

      // Owner with A in M and B in M or E
      line_a = fresh_line(bank, 1 % geom.sets);
      line_b = fresh_line(bank, 2 % geom.sets);
      line_c = fresh_line(bank, geom.set_of(line_b));
      asked = victim ? line_c : line_b;
      early_own(owner, line_a, 0, limit);
      early_own(owner, line_b, clean, limit);
      data_a = env.agents[owner].contents[line_a];
      data_b = env.agents[owner].contents[line_b];
      env.wait_idle();
      overtake_hold = hold;
      start = env.cycle;

      // ReadUnique of A, then the request that makes the bank snoop B
      early_request(writer, line_a, 0, limit, base);
      while (env.cycle < base + request_at - 1) next_cycle();
      if (shared || victim) load(requester, asked, 0);
      else store(requester, asked, 0);
      while (!(env.agents[requester].busy.exists(asked) && env.agents[requester].busy[asked].req_cycle >= 0) &&
             env.cycle < base + release_at - 1)
        next_cycle();
      if (!env.agents[requester].busy.exists(asked) || env.agents[requester].busy[asked].req_cycle < 0)
        fail($sformatf("%s: core %0d %s", what, requester, pending_text(requester, asked)));
      asked_sent = env.agents[requester].busy[asked].req_cycle;

      // The bank has decided the snoop of B and holds it
      while (env.cycle < base + release_at - 1) next_cycle();
      snoop_a = overtake_find(OVT_SNP, owner, line_a, base, CL2_SNP_INVALIDATE);
      credit = overtake_find(OVT_REQ_CREDIT, requester, '0, asked_sent);
      fill = overtake_find(OVT_AR, geom.port_of(line_c), line_c, asked_sent);
      if (snoop_a < 0) fail($sformatf("%s: no SnpInvalidate of %h reached core %0d by cycle %0d", what, line_a, owner,
                                      env.cycle));
      if (overtake_answer(owner, overtake_events[snoop_a].stag, overtake_events[snoop_a].cycle - 1) >= 0)
        fail($sformatf("%s: core %0d answered the snoop of %h before its release of %h, the case was not set up",
                       what, owner, line_a, line_b));
      if (credit < 0)
        fail($sformatf("%s: the REQ credit of core %0d's request of cycle %0d not back by cycle %0d, the case was not set up",
                       what, requester, asked_sent, env.cycle));
      if (victim && fill < 0)
        fail($sformatf("%s: no fill AR of %h by cycle %0d, the case was not set up", what, line_c, env.cycle));
      if (overtake_count(OVT_SNP, owner, line_b, start) != 0)
        fail($sformatf("%s: a snoop of %h reached core %0d before its release, the case was not set up", what, line_b,
                       owner));

      // Release of B overtaking the held snoop
      env.agents[owner].release_line(line_b);
      release_txn = env.agents[owner].srsp_queue[$].txn;
      deadline = base + release_at + 2 * hold + limit;
      do begin
        next_cycle();
        released = overtake_find(OVT_SRSP, owner, line_b, base, clean ? CL2_SRSP_EVICT : CL2_SRSP_WRITEBACK);
        answer_a = overtake_answer(owner, overtake_events[snoop_a].stag, overtake_events[snoop_a].cycle - 1);
        snoop_b = overtake_find(OVT_SNP, owner, line_b, start);
        answer_b = snoop_b < 0 ? -1 : overtake_answer(owner, overtake_events[snoop_b].stag,
                                                      overtake_events[snoop_b].cycle - 1);
        wb_ack = released < 0 ? -1 : overtake_wb_ack(owner, release_txn, overtake_events[released].cycle);
      end while (env.cycle < deadline &&
                 (released < 0 || answer_a < 0 || answer_b < 0 || wb_ack < 0 || line_pending(writer, line_a) ||
                  line_pending(requester, asked)));

      // The snoop of B, after the answer for A and the release
      if (released < 0) fail($sformatf("%s: the release of %h never left core %0d", what, line_b, owner));
      if (answer_a < 0)
        issue($sformatf("core %0d never answered the snoop of %h by cycle %0d", owner, line_a, env.cycle));
      else if (overtake_events[answer_a].opcode != CL2_SRSP_INV_DATA)
        issue($sformatf("core %0d answered the snoop of %h with %s, SnpRespIData expected", owner, line_a,
                        overtake_srsp_name(overtake_events[answer_a].opcode)));
      if (wb_ack < 0) issue($sformatf("no WbAck for the release of %h by cycle %0d", line_b, env.cycle));
      if (snoop_b < 0)
        issue($sformatf("no snoop of %h reached core %0d by cycle %0d, its %s left in cycle %0d and its answer for %h in cycle %0d",
                        line_b, owner, env.cycle, release_name, overtake_events[released].cycle, line_a,
                        answer_a < 0 ? -1 : overtake_events[answer_a].cycle));
      else begin
        overtake_event_t e = overtake_events[snoop_b];
        bit expected_opcode = shared ? CL2_SNP_SHARED : CL2_SNP_INVALIDATE;
        if (e.opcode != 3'(expected_opcode))
          issue($sformatf("snoop of %h to core %0d in cycle %0d is %s, %s expected", line_b, owner, e.cycle,
                          overtake_snp_name(e.opcode[0]), overtake_snp_name(expected_opcode)));
        if (answer_a < 0 || e.cycle <= overtake_events[answer_a].cycle)
          issue($sformatf("snoop of %h reached core %0d in cycle %0d, before its answer for %h (cycle %0d)", line_b,
                          owner, e.cycle, line_a, answer_a < 0 ? -1 : overtake_events[answer_a].cycle));
        if (e.cycle <= overtake_events[released].cycle)
          issue($sformatf("snoop of %h reached core %0d in cycle %0d, before its release (cycle %0d)", line_b, owner,
                          e.cycle, overtake_events[released].cycle));
        if (int'(e.stag[7:6]) != bank)
          issue($sformatf("snoop of %h came with tag %h, bank %0d expected", line_b, e.stag, bank));
        if (victim && !(e.stag[5:0] inside {[32 : 39]}))
          issue($sformatf("snoop of %h came with tag %h, which names no victim entry", line_b, e.stag));
        if (!victim && e.stag[5:0] >= 32)
          issue($sformatf("snoop of %h came with tag %h, which names no MSHR", line_b, e.stag));
        if (answer_b < 0)
          issue($sformatf("core %0d never answered the snoop of %h of cycle %0d", owner, line_b, e.cycle));
        else if (overtake_events[answer_b].opcode != CL2_SRSP_INV)
          issue($sformatf("core %0d answered the snoop of %h with %s, SnpRespI expected", owner, line_b,
                          overtake_srsp_name(overtake_events[answer_b].opcode)));
      end

      // Requesters served with the latest data
      if (line_pending(writer, line_a))
        issue($sformatf("core %0d %s by cycle %0d", writer, pending_text(writer, line_a), env.cycle));
      else begin
        result = last(writer, line_a);
        if (result.rsp_opcode != CL2_RSP_DATA_UNIQUE || result.rsp_status != CL2_STATUS_OKAY)
          issue($sformatf("core %0d ReadUnique %h got %s status %0d", writer, line_a,
                          cl2_ref_model::rsp_name(result.rsp_opcode), result.rsp_status));
        else if (env.agents[writer].contents[line_a][CL2_LINE_W-1:64] != data_a[CL2_LINE_W-1:64])
          issue($sformatf("core %0d got %h for %h, core %0d held %h", writer, env.agents[writer].contents[line_a],
                          line_a, owner, data_a));
      end
      if (line_pending(requester, asked))
        issue($sformatf("core %0d %s by cycle %0d", requester, pending_text(requester, asked), env.cycle));
      else begin
        bit [2:0] grant = shared ? CL2_RSP_DATA_SHARED : CL2_RSP_DATA_UNIQUE;
        line_data_t expected_data = victim ? cl2_ref_model::initial_data(line_c) : data_b;
        result = last(requester, asked);
        if (result.rsp_opcode != grant || result.rsp_status != CL2_STATUS_OKAY)
          issue($sformatf("core %0d %s %h got %s status %0d, %s expected", requester,
                          cl2_ref_model::req_name(result.req.opcode), asked, cl2_ref_model::rsp_name(result.rsp_opcode),
                          result.rsp_status, cl2_ref_model::rsp_name(grant)));
        else if (env.agents[requester].contents[asked][CL2_LINE_W-1:64] != expected_data[CL2_LINE_W-1:64] ||
                 (result.req.opcode == CL2_REQ_READ_SHARED && env.agents[requester].contents[asked] != expected_data))
          issue($sformatf("core %0d got %h for %h, %h expected", requester, env.agents[requester].contents[asked],
                          asked, expected_data));
      end

      // One snoop of B, nothing left open
      env.wait_idle();
      count_b = overtake_count(OVT_SNP, owner, line_b, start);
      if (count_b > 1) issue($sformatf("%0d snoops of %h reached core %0d", count_b, line_b, owner));
      env.apb.read(REG_CNT_PROTO_ERR, protocol);
      env.apb.read(REG_INT_STATUS, status);
      if (protocol != 0 || status[4])
        issue($sformatf("CNT_PROTO_ERR %0d, INT_STATUS %h, no protocol error expected", protocol, status));

      // B in memory after its eviction, then read through the L2. The
      // victim entry may write some cycles after the ports have gone quiet.
      if (victim) begin
        deadline = env.cycle + limit;
        if (clean) repeat (100) next_cycle();
        else begin
          while (env.memory_at_b.last_b(line_b) < start && env.cycle < deadline) next_cycle();
          if (env.memory_at_b.last_b(line_b) < start)
            issue($sformatf("no memory write of %h after its back-invalidation by cycle %0d", line_b, env.cycle));
        end
        if (env.memory_at_b.value(line_b) != data_b)
          issue($sformatf("memory holds %h for %h after its eviction, %h expected", env.memory_at_b.value(line_b),
                          line_b, data_b));
        env.write_masks(16'h0000);
        load(reader, line_b, 1);
        wait_line(reader, line_b, env.cycle + limit, done);
        if (!done) issue($sformatf("core %0d %s by cycle %0d", reader, pending_text(reader, line_b), env.cycle));
        else if (env.agents[reader].contents[line_b] != data_b)
          issue($sformatf("core %0d read %h for %h, %h expected", reader, env.agents[reader].contents[line_b], line_b,
                          data_b));
      end

      // Summary, in cycles from core 4's REQ
      victim_write = overtake_find(OVT_AW, geom.port_of(line_b), line_b, start);
      summary = $sformatf(
          "OVERTAKEN %s: REQ A at %0d, from there: snoop A %0d, core %0d REQ %0d, %s B %0d, WbAck %0d, answer A %0d, snoop B %0d, SnpRespI B %0d, grant A %0d, grant %s %0d",
          what, base, overtake_cycle(snoop_a, base), requester, asked_sent - base, release_name,
          overtake_cycle(released, base), overtake_cycle(wb_ack, base), overtake_cycle(answer_a, base),
          overtake_cycle(snoop_b, base), overtake_cycle(answer_b, base),
          line_pending(writer, line_a) ? -1 : last(writer, line_a).first_beat_cycle - base, grant_name,
          line_pending(requester, asked) ? -1 : last(requester, asked).first_beat_cycle - base);
      if (victim) summary = {summary, $sformatf(", fill AR C %0d, write of B %0d", overtake_cycle(fill, base),
                                                overtake_cycle(victim_write, base))};
      $display("[%0d] %s", env.cycle, summary);
      fail_on_issues(what);

      overtake_hold = 0;
      if (victim) env.write_masks(16'h0000);
      evict_all();
      env.finish();
    endtask
