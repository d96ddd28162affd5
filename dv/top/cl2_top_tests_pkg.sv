package cl2_top_tests_pkg;

  import cl2_ref_pkg::*;
  import cl2_axi_pkg::*;
  import cl2_l1_pkg::*;
  import cl2_env_pkg::*;

  // SECOND HIT SOURCE
  // Another master's reads added to the loaded-hit stream. The I/O master's
  // class comes from a package compiled after this one.
  virtual class cl2_side_load;
    // One-line reads of random pool lines over ids ARIDs, ARVALID held high
    // and as many reads open as the port accepts
    pure virtual task run(line_t pool[$], longint stop, int ids);

    // ARVALID to first data beat of every read that waited at some point
    // of [from, to), so its ARVALID came before to and its first beat at or
    // after from
    pure virtual function void latencies(longint from, longint to, ref int values[$], ref string names[$]);

    // One-line reads of the given lines in order, until stop
    pure virtual task run_lines(line_t lines[$], longint stop, int ids);

    // Reads past their AR handshake whose last R beat has not come
    pure virtual function int reads_in_flight();

    // Most reads open at once, cycles with ARVALID high and ARREADY low,
    // and reads issued and finished so far
    pure virtual function void port_stats(output int most_open, output longint held, output int issued,
                                          output int finished);
  endclass

  // VICTIM RAM BACK DOOR
  // Copy 0 is the array copy and copy 1 the L1 copy of a bank's victim
  // entries, each row in the data array's layout. Implemented next to the
  // design.
  virtual class cl2_victim_ram;
    pure virtual function bit [575:0] row(int bank, int copy, int entry);
    pure virtual function void flip(int bank, int copy, int entry, int bit_index);
    pure virtual function bit writes(int bank, longint unsigned la);  // a live entry not handed to a miss
    pure virtual function bit claimed(int bank, longint unsigned la);  // a live entry handed to a miss
  endclass

  class cl2_top_tests;
    cl2_env env;
    cl2_geometry geom;
    int next_tag = 1000;
    bit traffic_on;
    cl2_side_load io_load;

    // PORT EVENTS
    typedef struct {
      longint cycle;
      int core;
      bit [2:0] opcode;
      line_t line;
    } port_event_t;
    bit monitor_on;
    port_event_t snoops_seen[$];
    port_event_t srsp_seen[$];  // first beat of every SRSP message
    longint snoop_cycles[line_t][$];
    longint starve_from = -1;  // window in which idle REQ credits are counted
    longint starve_to = -1;
    int credit_idle[CL2_NCORE];

    // HIT TRAIL
    typedef enum {
      TR_REQ,
      TR_GRANT,
      TR_SNP,
      TR_SRSP,
      TR_IO_AR,
      TR_IO_R,
      TR_IO_AW,
      TR_IO_B,
      TR_MEM_AR,
      TR_MEM_R,
      TR_MEM_AW,
      TR_MEM_B,
      TR_APB,
      TR_IRQ
    } trail_kind_t;
    typedef struct {
      longint cycle;
      trail_kind_t kind;
      int who;  // core, AXI ID or memory port
      int code;  // opcode, response or register
      line_t first;
      line_t last;
      bit [31:0] value;
    } trail_event_t;
    bit trail_on;
    trail_event_t trail[$];
    int trail_io_reads[int][$];  // address events per ID, in handshake order
    int trail_io_writes[int][$];
    int trail_mem_reads[int][$];  // per port and ID
    int trail_mem_writes[int][$];
    bit trail_r_open[int];
    bit trail_irq;

    // SNOOPS BEHIND A RELEASE
    // Counted at the core ports per core and line: snoops that come between
    // a WriteBack or Evict and its WbAck, snoops that come after the WbAck
    // and before the line is granted again, and of the latter those that
    // come while a new ReadShared or ReadUnique of the line is open, the
    // SnpShared ones, and those with no request of another core open for
    // the line (back-invalidations).
    bit release_open[CL2_NCORE][line_t];
    bit acked_release[CL2_NCORE][line_t];
    line_t release_lines[CL2_NCORE][int];  // by txn
    line_t request_lines[CL2_NCORE][int];
    bit request_open[CL2_NCORE][line_t];
    bit read_open[CL2_NCORE][line_t];  // ReadShared or ReadUnique
    int snoops_before_wback;
    int snoops_after_wback;
    int snoops_after_request;
    int snoops_after_wback_shared;
    int snoops_after_wback_alone;

    function new(cl2_env env);
      this.env = env;
      geom = env.geom;
    endfunction

    task run(string name);
      case (name)
        "random": test_random();
        "targets": test_targets();
        "dr13": test_dr13();
        "dr01": test_dr01();
        "dr02": test_dr02();
        "wb_cross_snoop": test_wb_cross_snoop();
        "wb_cross_backinv": test_wb_cross_backinv();
        "upgrade_backinv": test_upgrade_backinv();
        "pinned_set": test_pinned_set();
        "dr08": test_dr08();
        "reset": test_reset();
        "link": test_link();
        "io": test_io();
        "regs": test_regs();
        "amo": test_amo();
        "throughput": test_throughput();
        "snooped_hit": test_snooped_hit();
        "loaded_hit": test_loaded_hit();
        "model_cex_1": test_model_cex_1();
        "model_cex_2": test_model_cex_2();
        "dr11": test_dr11();
        "io_stream": test_io_stream();
        default: env.fail({"unknown test ", name});
      endcase
    endtask

    // HELPERS
    function int arg(string name, int fallback);
      int value;
      if ($value$plusargs({name, "=%d"}, value)) return value;
      return fallback;
    endfunction

    function line_t fresh_line(int bank, int set);
      return geom.line_of(bank, set, longint'(next_tag++));
    endfunction

    function void set_latency(int low, int high);
      foreach (env.mems[p]) begin
        env.mems[p].min_latency = low;
        env.mems[p].max_latency = high;
      end
    endfunction

    task bring_up();
      env.start();
      env.wait_credits();
    endtask

    task load(int core, line_t la, int word = 0);
      env.agents[core].push(l1_op(OP_LOAD, la, word));
    endtask

    task store(int core, line_t la, int word = 0);
      env.agents[core].push(l1_op(OP_STORE, la, word));
    endtask

    task evict(int core, line_t la);
      env.agents[core].push(l1_op(OP_EVICT, la));
    endtask

    task evict_all();
      foreach (env.agents[c]) foreach (env.agents[c].state[la]) evict(c, la);
      env.wait_idle();
    endtask

    function cl2_axi_read find_fill(line_t la);
      cl2_axi_memory mem = env.mems[geom.port_of(la)];
      for (int i = mem.completed.size() - 1; i >= 0; i--) if (mem.completed[i].line == la) return mem.completed[i];
      return null;
    endfunction

    function longint fill_count();
      return env.mems[0].fills + env.mems[1].fills;
    endfunction

    function bit fill_requested(line_t la);
      cl2_axi_memory mem = env.mems[geom.port_of(la)];
      foreach (mem.reads[i]) if (mem.reads[i].line == la) return 1;
      return fill_started(la) || (mem.current != null && mem.current.line == la);
    endfunction

    // The memory port that a fill of this line is on has its first R beat
    function bit fill_started(line_t la);
      cl2_axi_memory mem = env.mems[geom.port_of(la)];
      if (mem.current != null && mem.current.line == la && mem.current.beat > 0) return 1;
      return find_fill(la) != null;
    endfunction

    // Snoops and SRSP messages at every core port, and cycles in which a
    // core holds a REQ credit with nothing to send
    task automatic monitor_ports();
      forever begin
        @(negedge env.sys.clk);
        #4;
        foreach (env.agents[c]) begin
          virtual cl2_core_if vif = env.agents[c].vif;
          if (vif.snp_valid) begin
            snoops_seen.push_back('{env.cycle, c, 3'(vif.snp_opcode), line_t'(vif.snp_addr)});
            snoop_cycles[line_t'(vif.snp_addr)].push_back(env.cycle);
          end
          if (vif.srsp_valid && (!vif.srsp_last || !(vif.srsp_opcode inside {CL2_SRSP_INV_DATA, CL2_SRSP_SHARED_DATA,
                                                                              CL2_SRSP_WRITEBACK})))
            srsp_seen.push_back('{env.cycle, c, vif.srsp_opcode, line_t'(vif.srsp_addr)});
          if (env.cycle >= starve_from && env.cycle < starve_to && env.agents[c].req_credits > 0 &&
              env.agents[c].req_queue.size() == 0)
            credit_idle[c]++;
        end
        if (trail_on) record_trail();
      end
    endtask

    function void trail_push(trail_kind_t kind, int who, int code, line_t first, line_t last, bit [31:0] value = 0);
      trail.push_back('{env.cycle, kind, who, code, first, last, value});
    endfunction

    // R and B events take the line and the address cycle of their burst
    function void trail_end(trail_kind_t kind, int who, int code, int opened);
      trail_push(kind, who, code, trail[opened].first, trail[opened].last, 32'(trail[opened].cycle));
    endfunction

    function line_t burst_last(bit [43:0] addr, bit [7:0] len, bit [2:0] size);
      return line_t'((addr + ((longint'(len) + 1) << size) - 1) >> 6);
    endfunction

    // Handshakes are seen here before the clock edge that takes them. R and
    // B find their line by ID, in the order of the address handshakes.
    function void record_trail();
      virtual cl2_axi_if io_vif = env.io.vif;
      foreach (env.agents[c]) begin
        virtual cl2_core_if vif = env.agents[c].vif;
        line_t la = line_t'(vif.req_addr >> 6);
        if (vif.req_valid) trail_push(TR_REQ, c, int'(vif.req_opcode), la, la);
        if (vif.snp_valid) trail_push(TR_SNP, c, int'(vif.snp_opcode), line_t'(vif.snp_addr), line_t'(vif.snp_addr));
        if (vif.srsp_valid && (!vif.srsp_last || !(vif.srsp_opcode inside {CL2_SRSP_INV_DATA, CL2_SRSP_SHARED_DATA,
                                                                          CL2_SRSP_WRITEBACK})))
          trail_push(TR_SRSP, c, int'(vif.srsp_opcode), line_t'(vif.srsp_addr), line_t'(vif.srsp_addr));
      end

      foreach (env.mems[p]) begin
        virtual cl2_axi_if vif = env.mems[p].vif;
        if (vif.arvalid && vif.arready) begin
          line_t la = line_t'(vif.araddr >> 6);
          trail_mem_reads[p * 64 + int'(vif.arid)].push_back(trail.size());
          trail_push(TR_MEM_AR, p, int'(vif.arid), la, la);
        end
        if (vif.rvalid && vif.rready) begin
          int key = p * 64 + int'(vif.rid);
          if (trail_mem_reads.exists(key) && trail_mem_reads[key].size() > 0) begin
            if (!trail_r_open.exists(key)) trail_end(TR_MEM_R, p, int'(vif.rresp), trail_mem_reads[key][0]);
            trail_r_open[key] = 1;
            if (vif.rlast) begin
              void'(trail_mem_reads[key].pop_front());
              trail_r_open.delete(key);
            end
          end
        end
        if (vif.awvalid && vif.awready) begin
          line_t la = line_t'(vif.awaddr >> 6);
          trail_mem_writes[p * 64 + int'(vif.awid)].push_back(trail.size());
          trail_push(TR_MEM_AW, p, int'(vif.awid), la, la);
        end
        if (vif.bvalid && vif.bready) begin
          int key = p * 64 + int'(vif.bid);
          if (trail_mem_writes.exists(key) && trail_mem_writes[key].size() > 0)
            trail_end(TR_MEM_B, p, int'(vif.bresp), trail_mem_writes[key].pop_front());
        end
      end

      if (io_vif.arvalid && io_vif.arready) begin
        line_t la = line_t'(io_vif.araddr >> 6);
        trail_io_reads[int'(io_vif.arid)].push_back(trail.size());
        trail_push(TR_IO_AR, int'(io_vif.arid), 0, la, burst_last(io_vif.araddr, io_vif.arlen, io_vif.arsize));
      end
      if (io_vif.rvalid && io_vif.rready && io_vif.rlast) begin
        int key = int'(io_vif.rid);
        if (trail_io_reads.exists(key) && trail_io_reads[key].size() > 0)
          trail_end(TR_IO_R, key, int'(io_vif.rresp), trail_io_reads[key].pop_front());
      end
      if (io_vif.awvalid && io_vif.awready) begin
        line_t la = line_t'(io_vif.awaddr >> 6);
        trail_io_writes[int'(io_vif.awid)].push_back(trail.size());
        trail_push(TR_IO_AW, int'(io_vif.awid), int'(io_vif.awlen), la,
                   burst_last(io_vif.awaddr, io_vif.awlen, io_vif.awsize));
      end
      if (io_vif.bvalid && io_vif.bready) begin
        int key = int'(io_vif.bid);
        if (trail_io_writes.exists(key) && trail_io_writes[key].size() > 0)
          trail_end(TR_IO_B, key, int'(io_vif.bresp), trail_io_writes[key].pop_front());
      end

      if (env.apb.vif.psel && env.apb.vif.penable && env.apb.vif.pready && env.apb.vif.pwrite)
        trail_push(TR_APB, 0, int'(env.apb.vif.paddr), 0, 0, env.apb.vif.pwdata);
      if (env.sys.irq != trail_irq) trail_push(TR_IRQ, 0, int'(env.sys.irq), 0, 0);
      trail_irq = env.sys.irq;
    endfunction

    function bit trail_in_set(line_t first, line_t last, line_t la);
      return (geom.bank_of(first) == geom.bank_of(la) && geom.set_of(first) == geom.set_of(la)) ||
             (geom.bank_of(last) == geom.bank_of(la) && geom.set_of(last) == geom.set_of(la));
    endfunction

    function string trail_text(trail_event_t e);
      case (e.kind)
        TR_REQ: return $sformatf("REQ   core %0d %s", e.who, cl2_ref_model::req_name(2'(e.code)));
        TR_GRANT: return $sformatf("RSP   core %0d first beat, REQ at %0d", e.who, e.value);
        TR_SNP:
        if (e.code == CL2_SNP_INVALIDATE) return $sformatf("SNP   core %0d SnpInvalidate", e.who);
        else return $sformatf("SNP   core %0d SnpShared", e.who);
        TR_SRSP: begin
          string names[6] = '{"Inv", "Shared", "InvData", "SharedData", "WriteBack", "Evict"};
          return $sformatf("SRSP  core %0d %s", e.who, e.code < 6 ? names[e.code] : "?");
        end
        TR_IO_AR: return $sformatf("IO AR id %0d", e.who);
        TR_IO_R: return $sformatf("IO R  id %0d last beat, resp %0d, AR at %0d", e.who, e.code, e.value);
        TR_IO_AW: return $sformatf("IO AW id %0d, %0d beats", e.who, e.code + 1);
        TR_IO_B: return $sformatf("IO B  id %0d resp %0d, AW at %0d", e.who, e.code, e.value);
        TR_MEM_AR: return $sformatf("AR    port %0d id %0d", e.who, e.code);
        TR_MEM_R: return $sformatf("R     port %0d first beat, resp %0d, AR at %0d", e.who, e.code, e.value);
        TR_MEM_AW: return $sformatf("AW    port %0d id %0d", e.who, e.code);
        TR_MEM_B: return $sformatf("B     port %0d resp %0d, AW at %0d", e.who, e.code, e.value);
        TR_APB: return $sformatf("APB   write %h data %h", 12'(e.code), e.value);
        default: return $sformatf("IRQ   %0d", e.code);
      endcase
    endfunction

    // Port events of a hit's line and set from a little before its REQ to
    // its first beat, line events ahead of set events when over the cap
    function void print_trail(string tag, cl2_l1_request hit, int core);
      line_t la = hit.req.line;
      int bank = geom.bank_of(la);
      longint from = hit.req_cycle - arg("trail_lead", 32);
      longint to = hit.first_beat_cycle;
      int cap = arg("trail_events", 40);
      trail_event_t shown[$];
      trail_event_t set_events[$];
      trail_event_t last_apb[$];
      int per_core[CL2_NCORE];
      int bank_grants = 0;
      int low = 0, high = trail.size();
      string counts = "";

      if (!trail_on) return;
      while (low < high) begin
        int middle = (low + high) / 2;
        if (trail[middle].cycle < from) low = middle + 1;
        else high = middle;
      end
      for (int i = low - 1; i >= 0 && last_apb.size() == 0; i--) if (trail[i].kind == TR_APB) last_apb.push_back(trail[i]);
      for (int i = low; i < trail.size() && trail[i].cycle <= to; i++) begin
        trail_event_t e = trail[i];
        if (e.kind == TR_REQ && e.who == core && e.cycle == hit.req_cycle && e.first == la) continue;
        if (e.kind inside {TR_APB, TR_IRQ} || (e.first <= la && la <= e.last)) shown.push_back(e);
        else if (trail_in_set(e.first, e.last, la)) set_events.push_back(e);
      end

      foreach (env.agents[c])
        for (int i = stream_base[c]; i < env.agents[c].done.size(); i++) begin
          cl2_l1_request entry = env.agents[c].done[i];
          trail_event_t e;
          if (entry.first_beat_cycle < from || entry.first_beat_cycle > to || entry == hit) continue;
          if (geom.bank_of(entry.req.line) == bank && entry.first_beat_cycle > hit.req_cycle) begin
            bank_grants++;
            per_core[c]++;
          end
          e = '{entry.first_beat_cycle, TR_GRANT, c, 0, entry.req.line, entry.req.line, 32'(entry.req_cycle)};
          if (entry.req.line == la) shown.push_back(e);
          else if (trail_in_set(la, la, entry.req.line)) set_events.push_back(e);
        end

      foreach (per_core[c]) counts = {counts, $sformatf(" %0d", per_core[c])};
      // I/O bursts come with core -1, timed from the first AxVALID to the first R beat or B
      if (core < 0)
        $display("%s trail: I/O line %h (bank %0d set %0d), valid at %0d, answered at %0d, %0d cycles", tag, la, bank,
                 geom.set_of(la), hit.req_cycle, to, to - hit.req_cycle);
      else
        $display("%s trail: core %0d line %h (bank %0d set %0d), REQ at %0d, first beat at %0d, %0d cycles", tag, core,
                 la, bank, geom.set_of(la), hit.req_cycle, to, to - hit.req_cycle);
      $display("%s trail: bank %0d gave %0d other grants after the REQ, by core:%s", tag, bank, bank_grants, counts);
      if (last_apb.size() > 0)
        $display("%s trail: last register write before, at %0d: %s", tag, last_apb[0].cycle, trail_text(last_apb[0]));

      set_events.sort(e) with (e.cycle);
      if (shown.size() > cap) shown = shown[0:cap-1];
      while (shown.size() < cap && set_events.size() > 0) shown.push_back(set_events.pop_front());
      shown.sort(e) with (e.cycle);
      foreach (shown[i]) begin
        string where = "";
        if (!(shown[i].kind inside {TR_APB, TR_IRQ})) begin
          where = $sformatf(" %h", shown[i].first);
          if (!(shown[i].first <= la && la <= shown[i].last)) where = {where, " (set)"};
        end
        $display("%s trail %5d %s%s", tag, shown[i].cycle - hit.req_cycle, trail_text(shown[i]), where);
      end
      if (set_events.size() > 0) $display("%s trail: %0d more set events left out", tag, set_events.size());
    endfunction

    function bit requested_by_other(int core, line_t la);
      foreach (request_open[c]) if (c != core && request_open[c].exists(la)) return 1;
      return 0;
    endfunction

    task automatic count_late_snoops();
      forever begin
        @(negedge env.sys.clk);
        #4;
        foreach (env.agents[c]) begin
          virtual cl2_core_if vif = env.agents[c].vif;
          if (vif.snp_valid) begin
            line_t la = line_t'(vif.snp_addr);
            if (release_open[c].exists(la)) snoops_before_wback++;
            else if (acked_release[c].exists(la)) begin
              snoops_after_wback++;
              if (read_open[c].exists(la)) snoops_after_request++;
              if (vif.snp_opcode == CL2_SNP_SHARED) snoops_after_wback_shared++;
              if (!requested_by_other(c, la)) snoops_after_wback_alone++;
              if (env.agents[c].trace) $display("[%0d] core %0d snoop %h after its WbAck", env.cycle, c, la);
            end
          end
          if (vif.srsp_valid && vif.srsp_opcode inside {CL2_SRSP_WRITEBACK, CL2_SRSP_EVICT} &&
              !(vif.srsp_opcode == CL2_SRSP_WRITEBACK && vif.srsp_last)) begin
            line_t la = line_t'(vif.srsp_addr);
            release_lines[c][int'(vif.srsp_txn)] = la;
            release_open[c][la] = 1;
            acked_release[c].delete(la);
          end
          if (vif.req_valid) begin
            line_t la = line_t'(vif.req_addr >> 6);
            request_lines[c][int'(vif.req_txn)] = la;
            request_open[c][la] = 1;
            if (vif.req_opcode inside {CL2_REQ_READ_SHARED, CL2_REQ_READ_UNIQUE}) read_open[c][la] = 1;
          end
          if (vif.rsp_valid && vif.rsp_last) begin
            int txn = int'(vif.rsp_txn);
            if (vif.rsp_opcode == CL2_RSP_WB_ACK && release_lines[c].exists(txn)) begin
              line_t la = release_lines[c][txn];
              release_lines[c].delete(txn);
              release_open[c].delete(la);
              acked_release[c][la] = 1;
            end else if (vif.rsp_opcode != CL2_RSP_WB_ACK && request_lines[c].exists(txn)) begin
              line_t la = request_lines[c][txn];
              request_lines[c].delete(txn);
              request_open[c].delete(la);
              read_open[c].delete(la);
              if (vif.rsp_status == CL2_STATUS_OKAY) acked_release[c].delete(la);
            end
          end
        end
      end
    endtask

    function void start_monitor();
      if (monitor_on) return;
      monitor_on = 1;
      fork
        monitor_ports();
      join_none
    endfunction

    function bit snooped_between(line_t la, longint from, longint to);
      if (!snoop_cycles.exists(la)) return 0;
      foreach (snoop_cycles[la][i]) if (snoop_cycles[la][i] >= from && snoop_cycles[la][i] <= to) return 1;
      return 0;
    endfunction

    task read_reg(bit [11:0] addr, output bit [31:0] value);
      env.apb.read(addr, value);
    endtask

    // Error registers against what the memory models injected
    task check_error_registers();
      bit [31:0] status, info, addr_lo, addr_hi, count;
      int fill_errors = env.mems[0].fill_errors_injected + env.mems[1].fill_errors_injected;
      int write_errors = env.mems[0].write_errors_injected + env.mems[1].write_errors_injected;
      int error_grants = 0;
      bit found = 0;
      line_t logged;
      env.wait_idle();
      foreach (env.agents[c]) error_grants += env.agents[c].error_grants;
      read_reg(REG_INT_STATUS, status);
      read_reg(REG_ERR_INFO, info);
      read_reg(REG_ERR_ADDR_LO, addr_lo);
      read_reg(REG_ERR_ADDR_HI, addr_hi);
      read_reg(REG_CNT_BUS_ERR, count);
      $display("errors injected: fill %0d write %0d; error grants %0d; INT_STATUS %h ERR_INFO %h CNT_BUS_ERR %0d",
               fill_errors, write_errors, error_grants, status, info, count);
      if (status[2] != (fill_errors > 0)) env.fail($sformatf("INT_STATUS fill bus error bit %0d", status[2]));
      if (status[3] != (write_errors > 0)) env.fail($sformatf("INT_STATUS writeback bus error bit %0d", status[3]));
      if (status[4]) env.fail("protocol error flagged");
      if (error_grants < fill_errors) env.fail("fewer error responses than failed fills");
      if (fill_errors + write_errors > 0) begin
        if (!info[0]) env.fail("ERR_INFO not valid after bus errors");
        if (!(info[3:1] inside {3'd3, 3'd4})) env.fail($sformatf("ERR_INFO type %0d", info[3:1]));
        if (fill_errors == 0 && info[3:1] != 3'd4) env.fail("ERR_INFO type is not writeback bus error");
        if (write_errors == 0 && info[3:1] != 3'd3) env.fail("ERR_INFO type is not fill bus error");
        logged = line_t'({addr_hi[11:0], addr_lo} >> 6);
        foreach (env.mems[p]) foreach (env.mems[p].error_lines[i]) if (env.mems[p].error_lines[i] == logged) found = 1;
        if (!found) env.fail($sformatf("ERR_ADDR %h is no line with an injected error", {addr_hi[11:0], addr_lo}));
        if (count != fill_errors + write_errors)
          env.fail($sformatf("CNT_BUS_ERR %0d, %0d bus error events", count, fill_errors + write_errors));
        env.apb.write(REG_CNT_BUS_ERR, 32'h0);
        read_reg(REG_CNT_BUS_ERR, count);
        if (count != 0) env.fail($sformatf("CNT_BUS_ERR %0d after writing zero", count));
        if (!env.sys.irq) env.fail("irq low with enabled error bits set");
        env.apb.write(REG_INT_STATUS, 32'h1F);
        env.apb.write(REG_ERR_CLEAR, 32'h1);
        read_reg(REG_INT_STATUS, status);
        read_reg(REG_ERR_INFO, info);
        if (status != 0) env.fail($sformatf("INT_STATUS %h after clearing", status));
        if (info[0]) env.fail("ERR_INFO still valid after ERR_CLEAR");
        env.wait_cycles(2);
        if (env.sys.irq) env.fail("irq high after clearing INT_STATUS");
      end
    endtask

    task check_no_errors();
      bit [31:0] status;
      read_reg(REG_INT_STATUS, status);
      if (status != 0) env.fail($sformatf("INT_STATUS %h without injected errors", status));
    endtask

    // RANDOM TRAFFIC
    // The traffic pauses between rounds and the arrays are compared with the
    // L1s while nothing is in flight.
    task traffic_rounds(line_t pool[$], int ops, int rounds);
      for (int round = 0; round < rounds; round++) begin
        env.random_traffic(pool, (ops * (round + 1)) / rounds - (ops * round) / rounds);
        env.check_inclusion($sformatf("after round %0d", round + 1));
      end
    endtask

    task test_random();
      line_t pool[$];
      int ops = arg("ops", 400);
      int pool_size = arg("pool", 64);
      int sets_used = arg("sets_used", geom.sets < 4 ? geom.sets : 4);
      bit masks = arg("masks", 0);
      bit backpressure = arg("bp", 0);
      bit errors = arg("errors", 0);
      int rounds = arg("rounds", 4);
      bit overtaken = arg("overtaken", 0);

      set_latency(arg("min_latency", 2), arg("max_latency", 86));
      foreach (env.mems[p]) begin
        env.mems[p].r_gap_pct = arg("rgaps", 0);
        env.mems[p].beat1_error_only = arg("beat1", 0);
      end
      env.knobs.evict_permille = arg("evict", 4);
      env.knobs.capacity = arg("capacity", 6);
      env.knobs.credit_delay = 2;
      env.knobs.ack_delay = 3;
      env.knobs.snoop_delay = 2;
      env.knobs.drop_on_shared_pct = 20;
      void'($value$plusargs("slow_cores=%h", env.knobs.slow_cores));
      env.knobs.slow_snoop_min = arg("slow_min", env.knobs.slow_snoop_min);
      env.knobs.slow_snoop_max = arg("slow_max", env.knobs.slow_snoop_max);
      env.knobs.release_wanted_pct = arg("release_wanted", 0);
      env.knobs.rerequest_pct = arg("rerequest", 0);
      if (backpressure) begin
        env.knobs.snp_credits = 1;
        env.knobs.rsp_credits = 1;
        env.knobs.credit_delay = 6;
        env.knobs.ack_delay = 10;
        env.knobs.snoop_delay = 5;
        env.knobs.req_pct = 60;
        env.knobs.srsp_pct = 50;
        foreach (env.mems[p]) begin
          env.mems[p].ar_ready_pct = 40;
          env.mems[p].aw_ready_pct = 40;
          env.mems[p].w_ready_pct = 50;
          env.mems[p].r_gap_pct = 30;
        end
      end
      foreach (env.agents[c]) env.agents[c].drop_all();
      bring_up();
      env.apb.write(REG_INT_ENABLE, 32'h1F);
      if (masks) for (int c = 0; c < CL2_NCORE; c++) env.apb.write(REG_PART_MASK_CORE + 12'(4 * c), 32'h3 << (2 * c));
      if (errors) begin
        foreach (env.mems[p]) begin
          env.mems[p].fill_error_pct = arg("fill_err", 8);
          env.mems[p].write_error_pct = arg("write_err", 8);
        end
      end
      env.make_pool(pool, pool_size, sets_used, geom.banks);
      fork
        count_late_snoops();
      join_none

      if (masks) begin
        fork
          traffic_rounds(pool, ops, rounds);
          begin
            // Masks change under traffic, through zero
            env.wait_cycles(2000);
            env.write_masks(16'h0000);
            env.wait_cycles(1500);
            for (int c = 0; c < CL2_NCORE; c++) env.apb.write(REG_PART_MASK_CORE + 12'(4 * c), 32'h1 << c);
          end
        join
      end else traffic_rounds(pool, ops, rounds);

      env.wait_idle();
      foreach (env.mems[p]) begin
        env.mems[p].fill_error_pct = 0;
        env.mems[p].write_error_pct = 0;
      end
      if (errors) check_error_registers();
      else check_no_errors();
      $display("snoops behind a release: %0d before its WbAck, %0d after it", snoops_before_wback, snoops_after_wback);
      $display("snoops after a WbAck: %0d with the line asked for again, %0d SnpShared, %0d with no other request open",
               snoops_after_request, snoops_after_wback_shared, snoops_after_wback_alone);
      if (overtaken && snoops_after_wback == 0) env.fail_at_end("no snoop reached a core after its WbAck for the line");
      if (overtaken && snoops_after_request == 0)
        env.fail_at_end("no snoop reached a core after its WbAck and a new request of the line");
      env.finish();
    endtask

    // TARGETS
    // Unloaded figures with one request at a time and memory always ready.
    task test_targets();
      int hit_latency[$];
      int miss_to_arvalid[$];
      int r_to_data[$];
      int count11 = 0, count12 = 0, other = 0;
      int worst_hit = 0, worst_ar = 0, worst_r = 0;
      cl2_l1_request entry;
      set_latency(20, 40);
      bring_up();

      for (int i = 0; i < 32; i++) begin
        int core = i % CL2_NCORE;
        line_t la = fresh_line(i % geom.banks, (i * 37) % geom.sets);
        cl2_axi_read fill;
        longint fills;

        // Miss with a forwarded fill
        load(core, la, i % WORDS);
        env.wait_idle();
        entry = env.agents[core].done[$];
        fill = find_fill(la);
        if (fill == null) env.fail($sformatf("no fill for miss %h", la));
        miss_to_arvalid.push_back(int'(fill.arvalid_cycle - entry.req_cycle));
        r_to_data.push_back(int'(entry.first_beat_cycle - fill.first_r_cycle));
        evict(core, la);
        env.wait_idle();

        // Hits on a line no L1 holds, from this and other cores
        for (int k = 0; k < 3; k++) begin
          int other_core = (core + k) % CL2_NCORE;
          fills = fill_count();
          load(other_core, la, (i + k) % WORDS);
          env.wait_idle();
          if (fill_count() != fills) env.fail($sformatf("line %h was not kept by the L2", la));
          entry = env.agents[other_core].done[$];
          hit_latency.push_back(int'(entry.first_beat_cycle - entry.req_cycle));
          if (entry.first_beat_cycle - entry.req_cycle > 12)
            $display("hit %h took %0d cycles from REQ cycle %0d", la, entry.first_beat_cycle - entry.req_cycle,
                     entry.req_cycle);
          evict(other_core, la);
          env.wait_idle();
        end
      end

      // Two lines of one set taken in turn, so the predicted way is wrong
      begin
        line_t pair[2];
        pair[0] = fresh_line(0, 1);
        pair[1] = fresh_line(0, 1);
        foreach (pair[j]) begin
          load(0, pair[j]);
          env.wait_idle();
          evict(0, pair[j]);
          env.wait_idle();
        end
        for (int k = 0; k < 16; k++) begin
          load(k % CL2_NCORE, pair[k%2]);
          env.wait_idle();
          entry = env.agents[k%CL2_NCORE].done[$];
          hit_latency.push_back(int'(entry.first_beat_cycle - entry.req_cycle));
          if (entry.first_beat_cycle - entry.req_cycle > 12)
            $display("hit %h (set shared with %h) took %0d cycles from REQ cycle %0d", pair[k%2], pair[1-k%2],
                     entry.first_beat_cycle - entry.req_cycle, entry.req_cycle);
          evict(k % CL2_NCORE, pair[k%2]);
          env.wait_idle();
        end
      end

      foreach (hit_latency[i]) begin
        if (hit_latency[i] == 11) count11++;
        else if (hit_latency[i] == 12) count12++;
        else other++;
        if (hit_latency[i] > worst_hit) worst_hit = hit_latency[i];
      end
      foreach (miss_to_arvalid[i]) if (miss_to_arvalid[i] > worst_ar) worst_ar = miss_to_arvalid[i];
      foreach (r_to_data[i]) if (r_to_data[i] > worst_r) worst_r = r_to_data[i];
      $display("TARGET unloaded_hit max=%0d (limit 12) hits=%0d at11=%0d at12=%0d other=%0d", worst_hit,
               hit_latency.size(), count11, count12, other);
      $display("TARGET miss_to_arvalid max=%0d (limit 8) misses=%0d", worst_ar, miss_to_arvalid.size());
      $display("TARGET fill_r_to_core_data max=%0d (limit 3) fills=%0d", worst_r, r_to_data.size());
      if (worst_hit > 12) env.fail($sformatf("unloaded hit took %0d cycles", worst_hit));
      if (worst_ar > 8) env.fail($sformatf("request to ARVALID took %0d cycles", worst_ar));
      if (worst_r > 3) env.fail($sformatf("first R beat to core data took %0d cycles", worst_r));
      env.finish();
    endtask

    // DR-13: misses in both banks of one port in the same cycle
    task test_dr13();
      int worst = 0;
      int worst_gap = 0;
      set_latency(20, 30);
      bring_up();
      if (geom.banks != 4) env.fail("needs four banks");
      for (int trial = 0; trial < 8; trial++) begin
        int port = trial % 2;
        line_t la[2];
        cl2_l1_request entries[2];
        cl2_axi_read fills[2];
        la[0] = fresh_line(2 * port, trial * 3 % geom.sets);
        la[1] = fresh_line(2 * port + 1, trial * 3 % geom.sets);
        load(2 * trial % CL2_NCORE, la[0]);
        load((2 * trial + 1) % CL2_NCORE, la[1]);
        env.wait_idle();
        for (int j = 0; j < 2; j++) begin
          entries[j] = env.agents[(2 * trial + j) % CL2_NCORE].done[$];
          fills[j] = find_fill(la[j]);
          if (fills[j] == null) env.fail($sformatf("no fill for %h", la[j]));
        end
        if (entries[0].req_cycle != entries[1].req_cycle) env.fail("requests did not leave in the same cycle");
        $display("DR13 port %0d: REQ cycle %0d, bank %0d ARVALID cycle %0d (+%0d), bank %0d ARVALID cycle %0d (+%0d)",
                 port, entries[0].req_cycle, 2 * port, fills[0].arvalid_cycle,
                 fills[0].arvalid_cycle - entries[0].req_cycle, 2 * port + 1, fills[1].arvalid_cycle,
                 fills[1].arvalid_cycle - entries[1].req_cycle);
        // One AR per cycle: the first meets the target, the second follows it
        begin
          longint first = fills[0].arvalid_cycle < fills[1].arvalid_cycle ? fills[0].arvalid_cycle : fills[1].arvalid_cycle;
          longint second = fills[0].arvalid_cycle < fills[1].arvalid_cycle ? fills[1].arvalid_cycle : fills[0].arvalid_cycle;
          if (first - entries[0].req_cycle > worst) worst = int'(first - entries[0].req_cycle);
          if (second - first > worst_gap) worst_gap = int'(second - first);
        end
        evict_all();
      end
      $display("TARGET miss_to_arvalid_first_of_two max=%0d (limit 8)", worst);
      $display("TARGET second_ar_after_first max=%0d (limit 1)", worst_gap);
      if (worst > 8) env.fail($sformatf("simultaneous misses: request to first ARVALID %0d cycles", worst));
      if (worst_gap > 1) env.fail($sformatf("simultaneous misses: second AR %0d cycles after the first", worst_gap));
      env.finish();
    endtask

    // DR-01: a second ReadShared close behind the first grant of a miss
    task test_dr01();
      set_latency(20, 40);
      bring_up();
      for (int mode = 0; mode < 3; mode++) begin
        for (int delay = 0; delay < (mode == 2 ? 40 : 10); delay++) begin
          line_t la = fresh_line(0, delay % geom.sets);
          load(0, la);
          if (mode == 2) begin
            // relative to the AR, sweeping the merge window and the first grant
            while (!fill_requested(la)) env.wait_cycles(1);
          end else if (mode == 0) begin
            // relative to the first R beat of the fill
            while (!fill_started(la)) env.wait_cycles(1);
          end else begin
            // relative to the first grant beat at core 0
            while (!(env.agents[0].busy.exists(la) && env.agents[0].busy[la].first_beat_cycle >= 0) &&
                   env.agents[0].get_state(la) == MESI_I)
            env.wait_cycles(1);
          end
          env.wait_cycles(delay);
          load(1, la);
          env.wait_idle();
          store(0, la, 1);
          load(1, la, 1);
          load(2, la, 1);
          env.wait_idle();
          evict_all();
        end
      end
      env.finish();
    endtask

    // DR-02: R-beat gaps, SLVERR on the second beat only, every way pinned
    task test_dr02();
      line_t pool[$];
      set_latency(40, 86);
      foreach (env.mems[p]) begin
        env.mems[p].r_gap_pct = 50;
        env.mems[p].beat1_error_only = 1;
      end
      env.knobs.max_outstanding = 4;
      env.knobs.capacity = 8;
      bring_up();
      env.apb.write(REG_INT_ENABLE, 32'h1F);
      foreach (env.mems[p]) env.mems[p].fill_error_pct = 25;
      for (int round = 0; round < 3; round++) begin
        // 24 misses on one set of 16 ways
        for (int c = 0; c < CL2_NCORE; c++)
          for (int k = 0; k < 3; k++) begin
            line_t la = fresh_line(0, round % geom.sets);
            if (round == 1) store(c, la, k);
            else load(c, la, k);
          end
        env.wait_idle();
        evict_all();
      end
      env.make_pool(pool, 40, 1, 1);
      env.random_traffic(pool, 150);
      env.wait_idle();
      foreach (env.mems[p]) env.mems[p].fill_error_pct = 0;
      check_error_registers();
      env.finish();
    endtask

    // WriteBack crossing a snoop from a request to the same line (the
    // WriteBack merges into the MSHR that snoops it)
    task test_wb_cross_snoop();
      set_latency(10, 30);
      bring_up();
      for (int round = 0; round < 2; round++) begin
        for (int delay = 0; delay < 14; delay++) begin
          line_t la = fresh_line(0, delay % geom.sets);
          store(0, la, 2);
          env.wait_idle();
          if (round == 0) load(1, la, 2);
          else store(1, la, 3);
          env.wait_cycles(delay);
          evict(0, la);
          env.wait_idle();
          load(2, la, 2);
          load(3, la, 3);
          env.wait_idle();
          evict_all();
        end
      end
      env.finish();
    endtask

    // DR-03: WriteBack crossing the back-invalidation of its line. With one
    // way allowed, a miss in the set always evicts the line held dirty.
    task test_wb_cross_backinv();
      set_latency(10, 30);
      bring_up();
      env.write_masks(16'h0001);
      for (int delay = 0; delay < 20; delay++) begin
        int set = delay % geom.sets;
        line_t victim = fresh_line(0, set);
        line_t other = fresh_line(0, set);
        store(0, victim, 1);
        env.wait_idle();
        load(1, other);
        env.wait_cycles(delay);
        evict(0, victim);
        env.wait_idle();
        load(2, victim, 1);
        env.wait_idle();
        evict_all();
      end
      env.write_masks(16'h0000);
      env.finish();
    endtask

    // DR-04: a sharer upgrading (and another core reading) while the clean
    // shared line is evicted and back-invalidated
    task test_upgrade_backinv();
      set_latency(10, 30);
      bring_up();
      env.write_masks(16'h0001);
      for (int round = 0; round < 2; round++) begin
        for (int delay = 0; delay < 20; delay++) begin
          int set = delay % geom.sets;
          line_t shared_line = fresh_line(0, set);
          line_t other = fresh_line(0, set);
          load(0, shared_line);
          env.wait_idle();
          load(1, shared_line);
          env.wait_idle();
          if (round == 1) begin
            // L2-dirty copy: a third core wrote it back before the sharers read
            evict_all();
            store(5, shared_line, 4);
            env.wait_idle();
            evict(5, shared_line);
            env.wait_idle();
            load(0, shared_line);
            load(1, shared_line);
            env.wait_idle();
          end
          load(2, other);
          env.wait_cycles(delay);
          store(0, shared_line, 5);
          load(3, shared_line, 5);
          env.wait_idle();
          load(4, shared_line, 5);
          env.wait_idle();
          evict_all();
        end
      end
      env.write_masks(16'h0000);
      env.finish();
    endtask

    // Every way of a set pinned by misses in flight
    task test_pinned_set();
      set_latency(80, 86);
      env.knobs.max_outstanding = 4;
      env.knobs.capacity = 8;
      bring_up();
      for (int round = 0; round < 4; round++) begin
        for (int c = 0; c < CL2_NCORE; c++)
          for (int k = 0; k < 3; k++) begin
            line_t la = fresh_line(0, round % 2);
            if ((c + k + round) % 3 == 0) store(c, la, k);
            else load(c, la, k);
          end
        env.wait_idle();
        if (round % 2 == 1) evict_all();
      end
      env.finish();
    endtask

    // DR-08: masks rewritten through zero while misses wait for a way
    task test_dr08();
      bit [15:0] first_mask[3] = '{16'h0003, 16'h0001, 16'h0100};
      bit [15:0] last_mask[3] = '{16'h00F0, 16'h0001, 16'h0200};
      set_latency(80, 86);
      env.knobs.max_outstanding = 3;
      env.knobs.capacity = 8;
      bring_up();
      for (int round = 0; round < 3; round++) begin
        env.write_masks(first_mask[round]);
        for (int c = 0; c < CL2_NCORE; c++)
          for (int k = 0; k < 2; k++) load(c, fresh_line(0, round % geom.sets), k);
        env.wait_cycles(40);
        env.write_masks(16'h0000);
        env.wait_cycles(10);
        env.write_masks(last_mask[round]);
        env.wait_idle();
        evict_all();
      end
      env.write_masks(16'h0000);
      env.finish();
    endtask

    // RESET
    task poll_init(input longint release_cycle);
      bit [31:0] value;
      longint read_cycle;
      env.init_zero_cycle = -1;
      env.wait_cycles(arg("apb_delay", 0));
      env.apb.read(REG_ID, value);
      if (value != 32'h434C3200) env.fail($sformatf("ID %h in the first access after reset", value));
      do begin
        env.apb.read(REG_STATUS, value);
        read_cycle = env.cycle - 1;
        if (!value[0]) env.init_zero_cycle = read_cycle;
        // Cycle R is at most three edges after release, INIT_DONE by R + SETS + 3
        if (!value[0] && read_cycle > release_cycle + 3 + geom.sets + 3)
          env.fail($sformatf("INIT_DONE still low %0d cycles after release", read_cycle - release_cycle));
      end while (!value[0]);
      $display("INIT_DONE read high %0d cycles after reset release", env.cycle - release_cycle);
    endtask

    task check_credits_after_init(longint release_cycle);
      foreach (env.agents[c]) begin
        if (env.agents[c].first_req_credit_cycle < 0) env.fail($sformatf("core %0d got no REQ credit", c));
        if (env.agents[c].first_req_credit_cycle <= env.init_zero_cycle)
          env.fail($sformatf("core %0d REQ credit at %0d, STATUS.INIT_DONE still low at %0d", c,
                             env.agents[c].first_req_credit_cycle, env.init_zero_cycle));
      end
      if (env.io.first_ready_cycle >= 0 && env.io.first_ready_cycle <= env.init_zero_cycle)
        env.fail("I/O port ready before STATUS.INIT_DONE");
      $display("first REQ credit %0d cycles after release, last STATUS read with INIT_DONE=0 at %0d (release %0d)",
               env.agents[0].first_req_credit_cycle - release_cycle, env.init_zero_cycle, release_cycle);
    endtask

    task test_reset();
      line_t pool[$];
      longint release_cycle;
      set_latency(2, 86);
      env.knobs.evict_permille = 4;
      bring_up();
      env.make_pool(pool, 48, geom.sets < 4 ? geom.sets : 4, geom.banks);
      for (int round = 0; round < 3; round++) begin
        // The inner fork keeps disable fork away from the cycle loop
        fork
          begin
            fork
              env.random_traffic(pool, 400);
              env.wait_cycles(300 + $urandom_range(700));
            join_any
            disable fork;
          end
        join
        $display("[%0d] reset in mid-traffic", env.cycle);
        env.io.reads_to_issue = 4;
        env.io.writes_to_issue = 4;
        env.reset_block(3 + round);
        release_cycle = env.cycle;
        // Offered in the first cycle after release, they wait for credits
        foreach (env.agents[c]) load(c, pool[c], c % WORDS);
        poll_init(release_cycle);
        env.wait_credits();
        check_credits_after_init(release_cycle);
        env.random_traffic(pool, 100);
        env.wait_idle();
      end
      env.finish();
    endtask

    // Link levels rising at different times on each side
    task test_link();
      line_t pool[$];
      longint release_cycle;
      for (int c = 4; c < CL2_NCORE; c++) env.core_ready[c] = 0;
      env.start();
      release_cycle = env.cycle;
      env.make_pool(pool, 32, geom.sets < 4 ? geom.sets : 4, geom.banks);
      foreach (env.agents[c]) load(c, pool[c]);
      for (int c = 4; c < CL2_NCORE; c++) begin
        env.wait_cycles(c == 4 ? 1 : 150 * (c - 4));
        env.core_ready[c] = 1;
        $display("core %0d link level raised %0d cycles after reset release", c, env.cycle - release_cycle);
      end
      env.wait_credits();
      foreach (env.agents[c])
        $display("core %0d first REQ credit at +%0d", c, env.agents[c].first_req_credit_cycle - release_cycle);
      env.random_traffic(pool, 150);
      env.finish();
    endtask

    // I/O PORT
    task test_io();
      line_t pool[$];
      longint release_cycle;
      env.io.reads_to_issue = 80;
      env.io.writes_to_issue = 80;
      env.start();
      release_cycle = env.cycle;
      poll_init(release_cycle);
      env.wait_credits();
      check_credits_after_init(release_cycle);
      env.make_pool(pool, 64, geom.sets < 8 ? geom.sets : 8, geom.banks);
      env.random_traffic(pool, 100);
      env.wait_idle();
      $display("I/O reads %0d writes %0d answered %s", env.io.reads_done, env.io.writes_done,
               env.build.has_io ? "by the coherent port" : "with DECERR");
      if (env.io.reads_done != 80 || env.io.writes_done != 80) env.fail("I/O bursts missing");
      env.finish();
    endtask

    // REGISTERS
    task test_regs();
      bit [31:0] value;
      int log_sets = $clog2(geom.sets);
      env.start();
      env.wait_cycles(arg("apb_delay", 0));
      env.apb.read(REG_ID, value);
      if (value != 32'h434C3200) env.fail($sformatf("ID %h", value));
      env.apb.read(REG_VERSION, value);
      if (value != 32'h00010000) env.fail($sformatf("VERSION %h", value));
      env.apb.read(REG_BUILD, value);
      $display("BUILD %h", value);
      if (value != (32'(geom.banks) | 32'(log_sets) << 4 | 32'(env.build.has_prefetch) << 8 |
                    32'(env.build.has_atomics) << 9 | 32'(env.build.has_io) << 10 |
                    32'(env.build.has_ecc) << 11 | 32'(env.build.has_counters) << 12))
        env.fail($sformatf("BUILD %h", value));
      env.apb.read(REG_ERR_CLEAR, value);
      if (value != 0) env.fail($sformatf("ERR_CLEAR reads %h", value));
      env.apb.write(REG_PART_MASK_CORE, 32'h0000_A5A5);
      env.apb.write(REG_PART_MASK_CORE, 32'h0000_3C3C, 0, 4'b0010);
      env.apb.read(REG_PART_MASK_CORE, value);
      if (value != 32'h0000_3CA5) env.fail($sformatf("mask after a one-lane write %h", value));
      env.apb.write(REG_PART_MASK_CORE, 32'hFFFF_0000);
      env.apb.read(REG_PART_MASK_CORE, value);
      if (value != 0) env.fail($sformatf("mask reserved bits read %h", value));
      poll_init(env.cycle);
      env.apb.read(REG_INT_STATUS, value);
      if (value != 0) env.fail($sformatf("INT_STATUS %h after reset", value));
      env.apb.read(REG_ERR_INFO, value);
      if (value[0]) env.fail("ERR_INFO valid after reset");
      for (int i = 0; i < CL2_NCORE + 1; i++) begin
        bit [11:0] addr = (i < CL2_NCORE) ? REG_PART_MASK_CORE + 12'(4 * i) : REG_PART_MASK_IO;
        bit [15:0] pattern = 16'h1234 * 16'(i + 1) ^ 16'hA5C3;
        env.apb.read(addr, value);
        if (value[15:0] != 0) env.fail($sformatf("mask %h reset value %h", addr, value));
        env.apb.write(addr, {16'h0, pattern});
        env.apb.read(addr, value);
        if (value[15:0] != pattern) env.fail($sformatf("mask %h read %h wrote %h", addr, value, pattern));
        env.apb.write(addr, 0);
      end
      env.apb.write(REG_INT_ENABLE, 32'h1F);
      env.apb.read(REG_INT_ENABLE, value);
      if (value[4:0] != 5'h1F) env.fail($sformatf("INT_ENABLE %h", value));
      if (env.sys.irq) env.fail("irq with no error");
      env.apb.write(REG_INT_ENABLE, 0);
      env.apb.write(REG_ID, 32'hFFFF_FFFF, 1);
      env.apb.write(REG_STATUS, 32'h1, 1);
      env.apb.read(12'hFFC, value, 1);
      env.apb.write(12'hFFC, 32'h1, 1);
      env.apb.read(12'h050, value, 1);
      env.apb.read(REG_ID, value);
      if (value != 32'h434C3200) env.fail("ID changed by a write");
      env.wait_credits();
      env.finish(0);
    endtask

    // AMO: the far-atomic unit is not built in this release
    task test_amo();
      line_t pool[$];
      int amos = 0;
      set_latency(2, 60);
      bring_up();
      // AMO to a line held exclusive and modified by another core
      for (int i = 0; i < 8; i++) begin
        line_t la = fresh_line(i % geom.banks, i % geom.sets);
        load(i, la);
        env.wait_idle();
        if (i % 2 == 1) store(i, la, 1);
        env.agents[(i + 1) % CL2_NCORE].push(l1_op(OP_AMO, la, i % WORDS));
        env.wait_idle();
        load((i + 2) % CL2_NCORE, la, 1);
        env.wait_idle();
      end
      env.make_pool(pool, 48, geom.sets < 4 ? geom.sets : 4, geom.banks);
      env.random_traffic(pool, 200, 30, 8, 15);
      env.wait_idle();
      foreach (env.agents[c]) amos += env.agents[c].amo_results;
      $display("AMO results %0d, all UNSUPP", amos);
      if (amos < 20) env.fail("too few AMOs answered");
      env.finish();
    endtask

    // HIT STREAMS
    // Every line of the pool is held in S by one anchor core, so a read of
    // it from any other core is a hit that needs no snoop. The other cores
    // read lines they do not hold, each core keeping enough requests queued
    // that it sends whenever it holds a REQ credit. With evicting set a core
    // evicts every line after its grant, as an L1 at capacity would.
    // Otherwise it keeps the line and reads each line of the pool at most
    // once, in random order.
    int anchor[line_t];
    int stream_base[CL2_NCORE];  // done entries before the stream

    task warm_up(line_t pool[$]);
      foreach (pool[i]) begin
        anchor[pool[i]] = i % CL2_NCORE;
        load(i % CL2_NCORE, pool[i], i % WORDS);
      end
      env.wait_idle();
      // A second reader's snoop leaves the anchor in S
      foreach (pool[i]) begin
        int reader = (i + 1 + (i / CL2_NCORE) % (CL2_NCORE - 1)) % CL2_NCORE;
        load(reader, pool[i], i % WORDS);
        evict(reader, pool[i]);
      end
      env.wait_idle();
      foreach (pool[i])
        if (env.agents[anchor[pool[i]]].get_state(pool[i]) != MESI_S)
          env.fail($sformatf("warm-up left line %h in %s at its anchor core %0d", pool[i],
                             env.agents[anchor[pool[i]]].get_state(pool[i]).name(), anchor[pool[i]]));
    endtask

    function void stream_knobs();
      env.knobs.capacity = 1 << 20;  // no capacity victims, the anchors stay
      env.knobs.max_outstanding = 24;
      env.knobs.rsp_credits = 4;
      env.knobs.snp_credits = 2;
      env.knobs.credit_delay = 0;
      env.knobs.ack_delay = 0;
      env.knobs.snoop_delay = 0;
      // the agents read the credit knobs only when their state is dropped
      foreach (env.agents[c]) env.agents[c].drop_all();
    endfunction

    task hit_stream(line_t pool[$], longint cycles, bit evicting, int depth = 16);
      longint stop = env.cycle + cycles;
      int pushed[CL2_NCORE];
      line_t unread[CL2_NCORE][$];
      longint picked_at[CL2_NCORE][line_t];
      int picks[CL2_NCORE];
      foreach (env.agents[c]) begin
        stream_base[c] = env.agents[c].done.size();
        foreach (pool[i]) if (anchor[pool[i]] != c) unread[c].push_back(pool[i]);
        unread[c].shuffle();
      end
      while (env.cycle < stop) begin
        foreach (env.agents[c]) begin
          cl2_l1_agent agent = env.agents[c];
          while (pushed[c] - (agent.done.size() - stream_base[c]) < depth) begin
            line_t la;
            if (evicting) begin
              int tries = 0;
              do begin
                la = pool[$urandom_range(pool.size() - 1)];
                tries++;
              end while ((anchor[la] == c || agent.state.exists(la) || agent.busy.exists(la) ||
                          agent.releasing.exists(la) || (picked_at[c].exists(la) && picks[c] - picked_at[c][la] < 32))
                         && tries < 1000);
              if (tries >= 1000) env.fail($sformatf("core %0d found no line to read", c));
              picked_at[c][la] = picks[c]++;
            end else begin
              if (unread[c].size() == 0) env.fail($sformatf("core %0d has read every line of the pool", c));
              la = unread[c].pop_front();
            end
            load(c, la, $urandom_range(WORDS - 1));
            if (evicting) evict(c, la);
            pushed[c]++;
          end
        end
        env.wait_cycles(1);
      end
    endtask

    // The L1s give up their lines a batch at a time, which keeps the agents'
    // operation queues short
    task evict_in_batches(int batch = 48);
      line_t held[CL2_NCORE][$];
      bit more;
      foreach (env.agents[c]) foreach (env.agents[c].state[la]) held[c].push_back(la);
      do begin
        more = 0;
        foreach (env.agents[c])
          for (int i = 0; i < batch && held[c].size() > 0; i++) begin
            evict(c, held[c].pop_front());
            more = 1;
          end
        env.wait_idle();
      end while (more);
    endtask

    // Grants whose first beat fell in [from, to)
    function void stream_grants(longint from, longint to, ref cl2_l1_request grants[$], ref int grant_core[$]);
      grants.delete();
      grant_core.delete();
      foreach (env.agents[c])
        for (int i = stream_base[c]; i < env.agents[c].done.size(); i++) begin
          cl2_l1_request entry = env.agents[c].done[i];
          if (entry.first_beat_cycle < from || entry.first_beat_cycle >= to) continue;
          if (!(entry.rsp_opcode inside {CL2_RSP_DATA_SHARED, CL2_RSP_DATA_UNIQUE})) continue;
          if (entry.rsp_status != CL2_STATUS_OKAY) continue;
          grants.push_back(entry);
          grant_core.push_back(c);
        end
    endfunction

    function real percent(longint part, longint whole);
      return whole == 0 ? 0.0 : 100.0 * real'(part) / real'(whole);
    endfunction

    function void print_credit_idle(string tag, longint window);
      longint idle = 0;
      foreach (credit_idle[c]) idle += credit_idle[c];
      $display("%s cycles in which a core held a REQ credit and had nothing queued: %0.1f%%", tag,
               percent(idle, window * CL2_NCORE));
    endfunction

    // THROUGHPUT
    // Uniform random read hits from eight cores over the four banks. Each
    // bank can deliver one line every two cycles.
    task test_throughput();
      line_t pool[$];
      cl2_l1_request grants[$];
      int grant_core[$];
      bit evicting = arg("evicting", 0);
      // Each core reads a kept line once, so the pool must outlast the stream
      int lines_per_bank = arg("lines_per_bank", evicting ? 128 : 2048);
      longint ramp = arg("ramp", 400);
      longint window = arg("window", 20000);
      longint t0, t1, fills_before, fills_in_window;
      int per_bank[4];
      int snooped = 0;
      int worst = 0;
      longint latency_sum = 0;
      real overall;
      string mode;
      int srsp_messages = 0;

      if (geom.banks != 4) env.fail("needs four banks");
      set_latency(2, 10);
      stream_knobs();
      start_monitor();
      bring_up();
      for (int b = 0; b < geom.banks; b++)
        for (int i = 0; i < lines_per_bank; i++) pool.push_back(fresh_line(b, (i * 7) % geom.sets));
      // Warm the pool up in slices. An agent scans its whole op queue every
      // cycle, so queueing thousands of lines at once slows the simulation.
      for (int first = 0; first < pool.size(); first += 512) warm_up(pool[first:first + 511]);

      t0 = env.cycle + ramp;
      t1 = t0 + window;
      starve_from = t0;
      starve_to = t1;
      fork
        hit_stream(pool, ramp + window + 200, evicting);
        begin
          env.wait_cycles(int'(t0 - env.cycle));
          fills_before = fill_count();
          env.wait_cycles(int'(t1 - env.cycle));
          fills_in_window = fill_count() - fills_before;
        end
      join
      env.wait_idle();

      stream_grants(t0, t1, grants, grant_core);
      foreach (grants[i]) begin
        int latency = int'(grants[i].first_beat_cycle - grants[i].req_cycle);
        per_bank[geom.bank_of(grants[i].req.line)]++;
        if (snooped_between(grants[i].req.line, grants[i].req_cycle, grants[i].first_beat_cycle)) snooped++;
        latency_sum += latency;
        if (latency > worst) worst = latency;
      end
      if (evicting) mode = "every line evicted after its grant";
      else mode = "lines kept in the L1";
      $display("THROUGHPUT %0d cycles measured after a ramp of %0d, %0d lines per bank, L1s with %0d RSP credits, %s",
               window, ramp, lines_per_bank, env.knobs.rsp_credits, mode);
      for (int b = 0; b < geom.banks; b++)
        $display("THROUGHPUT bank %0d: %0d lines, %0.1f%% of %0d", b, per_bank[b],
                 percent(per_bank[b], window / 2), window / 2);
      print_credit_idle("THROUGHPUT", window);
      foreach (srsp_seen[i]) if (srsp_seen[i].cycle >= t0 && srsp_seen[i].cycle < t1) srsp_messages++;
      $display("THROUGHPUT SRSP messages per core per cycle: %0.3f", real'(srsp_messages) / real'(window * CL2_NCORE));
      $display("THROUGHPUT hit latency average %0.1f, worst %0d cycles; fills in the window %0d",
               grants.size() == 0 ? 0.0 : real'(latency_sum) / grants.size(), worst, fills_in_window);
      overall = percent(grants.size(), window / 2 * geom.banks);
      $display("TARGET throughput=%0.1f%% (limit 90%%) lines=%0d snooped=%0d (%0.1f%% of hits)", overall,
               grants.size(), snooped, percent(snooped, grants.size()));
      if (fills_in_window != 0) env.fail($sformatf("%0d misses in a stream of hits", fills_in_window));
      if (overall < 90.0) env.fail($sformatf("throughput %0.1f%% of the data-array bandwidth", overall));
      env.check_inclusion("after the stream");
      evict_in_batches();
      env.finish();
    endtask

    // SNOOPED HIT
    // A line owned by one core (E, or M after a store) is read by another
    // core, and the owner answers the snoop in the cycle after it arrives.
    function int first_event(ref port_event_t events[$], input int core, line_t la, longint from);
      foreach (events[i]) if (events[i].core == core && events[i].line == la && events[i].cycle >= from) return i;
      return -1;
    endfunction

    task test_snooped_hit();
      string kinds[6] = '{"ReadShared, owner E, clean answer", "ReadShared, owner E, answer with data",
                          "ReadShared, owner M", "ReadUnique, owner E, clean answer",
                          "ReadUnique, owner E, answer with data", "ReadUnique, owner M"};
      int count[6];
      int low[6];
      int high[6];
      int trials = arg("trials", 48);
      int worst = 0;
      set_latency(10, 20);
      env.knobs.snoop_delay = 0;
      env.knobs.credit_delay = 0;
      env.knobs.ack_delay = 0;
      start_monitor();
      bring_up();
      foreach (low[k]) low[k] = 1 << 30;
      for (int i = 0; i < trials; i++) begin
        int owner = i % CL2_NCORE;
        int reader = (owner + 1 + (i / CL2_NCORE) % (CL2_NCORE - 1)) % CL2_NCORE;
        bit modified = (i / 2) % 2;
        bit unique_read = i % 2;
        int word = i % WORDS;
        line_t la = fresh_line(i % geom.banks, (i * 13) % geom.sets);
        cl2_l1_request entry;
        int snoop, answer, kind, latency;
        bit [2:0] want_snoop = unique_read ? 3'(CL2_SNP_INVALIDATE) : 3'(CL2_SNP_SHARED);
        bit [2:0] want_rsp = unique_read ? CL2_RSP_DATA_UNIQUE : CL2_RSP_DATA_SHARED;

        load(owner, la, word);
        if (modified) store(owner, la, word);
        env.wait_idle();
        if (env.agents[owner].get_state(la) != (modified ? MESI_M : MESI_E))
          env.fail($sformatf("core %0d holds %h in %s before the snooped read", owner, la,
                             env.agents[owner].get_state(la).name()));
        if (unique_read) store(reader, la, (word + 1) % WORDS);
        else load(reader, la, (word + 1) % WORDS);
        env.wait_idle();

        entry = env.agents[reader].done[$];
        snoop = first_event(snoops_seen, owner, la, entry.req_cycle);
        if (snoop < 0) env.fail($sformatf("core %0d read %h owned by core %0d without a snoop", reader, la, owner));
        answer = first_event(srsp_seen, owner, la, snoops_seen[snoop].cycle);
        if (answer < 0) env.fail($sformatf("no snoop response from core %0d for %h", owner, la));
        if (snoops_seen[snoop].opcode != want_snoop)
          env.fail($sformatf("%s of %h snooped core %0d with opcode %0d", cl2_ref_model::req_name(entry.req.opcode),
                             la, owner, snoops_seen[snoop].opcode));
        if (entry.rsp_opcode != want_rsp || entry.rsp_status != CL2_STATUS_OKAY)
          env.fail($sformatf("%s of %h answered %s status %0d", cl2_ref_model::req_name(entry.req.opcode), la,
                             cl2_ref_model::rsp_name(entry.rsp_opcode), entry.rsp_status));
        if (modified) kind = 2;
        else kind = (srsp_seen[answer].opcode inside {CL2_SRSP_INV_DATA, CL2_SRSP_SHARED_DATA}) ? 1 : 0;
        kind += unique_read ? 3 : 0;
        latency = int'(entry.first_beat_cycle - entry.req_cycle);
        $display("SNOOPED_HIT %h bank %0d core %0d from core %0d, %s: %s", la, geom.bank_of(la), reader, owner,
                 kinds[kind], $sformatf("REQ to SNP %0d, SNP to SRSP %0d, SRSP to data %0d, total %0d",
                                        snoops_seen[snoop].cycle - entry.req_cycle,
                                        srsp_seen[answer].cycle - snoops_seen[snoop].cycle,
                                        entry.first_beat_cycle - srsp_seen[answer].cycle, latency));
        count[kind]++;
        if (latency < low[kind]) low[kind] = latency;
        if (latency > high[kind]) high[kind] = latency;
        if (latency > worst) worst = latency;
        evict_all();
      end
      foreach (kinds[k])
        if (count[k] > 0)
          $display("SNOOPED_HIT %s: %0d reads, request valid to first beat %0d to %0d cycles", kinds[k], count[k],
                   low[k], high[k]);
      $display("FIGURE snooped_hit max=%0d (no target)", worst);
      env.finish();
    endtask

    // LOADED HIT
    // Eight cores saturate bank 0 with read hits, with +io=1 joined by the
    // I/O master's one-line reads of the same lines, and the worst request
    // valid to first beat is checked against the 96-cycle target. The I/O
    // master keeps ARVALID high and as many reads open as the port accepts,
    // its ARIDs rotating over +io_ids values (16 unless told otherwise). An
    // I/O read counts from its first ARVALID cycle, so a read held off by
    // ARREADY counts its wait.
    task test_loaded_hit();
      line_t pool[$];
      cl2_l1_request grants[$];
      int grant_core[$];
      int io_latencies[$];
      string io_names[$];
      bit with_io = arg("io", 0);
      int io_ids = arg("io_ids", 16);
      string sources = "eight cores";
      int lines = arg("lines", 128);
      longint ramp = arg("ramp", 400);
      longint window = arg("window", 4000);
      longint t0, t1, fills_before, fills_in_window;
      int worst = 0;
      int worst_index = -1;
      int io_worst = 0;
      int io_worst_index = -1;
      longint latency_sum = 0;
      longint io_latency_sum = 0;
      int io_most_open, io_issued, io_finished;
      longint io_held;
      int hits;

      set_latency(2, 10);
      stream_knobs();
      start_monitor();
      trail_on = 1;
      bring_up();
      for (int i = 0; i < lines; i++) pool.push_back(fresh_line(0, (i * 5) % geom.sets));
      warm_up(pool);

      if (with_io && (io_load == null || !env.build.has_io)) env.fail("the build has no I/O-coherent port to join the load");
      if (with_io) sources = $sformatf("eight cores and the I/O master, reads over %0d ARIDs", io_ids);
      $display("LOADED_HIT sources: %s", sources);

      t0 = env.cycle + ramp;
      t1 = t0 + window;
      starve_from = t0;
      starve_to = t1;
      fork
        hit_stream(pool, ramp + window + 200, 1);
        if (with_io) io_load.run(pool, t1 + 200, io_ids);
        begin
          env.wait_cycles(int'(t0 - env.cycle));
          fills_before = fill_count();
          env.wait_cycles(int'(t1 - env.cycle));
          fills_in_window = fill_count() - fills_before;
        end
      join
      env.wait_idle();

      stream_grants(t0, t1, grants, grant_core);
      foreach (grants[i]) begin
        int latency = int'(grants[i].first_beat_cycle - grants[i].req_cycle);
        latency_sum += latency;
        if (latency > worst) begin
          worst = latency;
          worst_index = i;
        end
      end
      if (with_io) io_load.latencies(t0, t1, io_latencies, io_names);
      foreach (io_latencies[i]) begin
        io_latency_sum += io_latencies[i];
        if (io_latencies[i] > io_worst) begin
          io_worst = io_latencies[i];
          io_worst_index = i;
        end
      end

      $display("LOADED_HIT %0d cycles measured after a ramp of %0d, %0d lines in bank 0", window, ramp, lines);
      $display("LOADED_HIT bank 0 delivered %0d core lines, %0.1f%% of %0d, and served %0d I/O reads", grants.size(),
               percent(grants.size(), window / 2), window / 2, io_latencies.size());
      print_credit_idle("LOADED_HIT", window);
      if (worst_index >= 0)
        $display("LOADED_HIT worst core hit: core %0d %h REQ at %0d, first beat at %0d (%0d cycles)",
                 grant_core[worst_index], grants[worst_index].req.line, grants[worst_index].req_cycle,
                 grants[worst_index].first_beat_cycle, worst);
      if (with_io) begin
        io_load.port_stats(io_most_open, io_held, io_issued, io_finished);
        $display("LOADED_HIT I/O port: at most %0d reads open, ARVALID waited for ARREADY in %0d cycles, %0d reads",
                 io_most_open, io_held, io_issued);
      end
      if (io_worst_index >= 0)
        $display("LOADED_HIT worst I/O read: %s (%0d cycles), average %0.1f over %0d reads", io_names[io_worst_index],
                 io_worst, real'(io_latency_sum) / io_latencies.size(), io_latencies.size());
      $display("LOADED_HIT maximum core hit %0d cycles", worst);
      if (with_io) $display("LOADED_HIT maximum I/O read %0d cycles", io_worst);
      hits = grants.size();
      $display("TARGET loaded_hit max=%0d (limit 96) average=%0.1f hits=%0d fills=%0d", worst,
               hits == 0 ? 0.0 : real'(latency_sum) / hits, hits, fills_in_window);
      if (with_io)
        $display("TARGET loaded_hit_io max=%0d (limit 96) average=%0.1f reads=%0d ids=%0d", io_worst,
                 io_latencies.size() == 0 ? 0.0 : real'(io_latency_sum) / io_latencies.size(), io_latencies.size(),
                 io_ids);
      if (worst > 96) print_trail("LOADED_HIT", grants[worst_index], grant_core[worst_index]);
      if (grants.size() == 0) env.fail("no hits in the window");
      if (with_io && io_latencies.size() == 0) env.fail("no I/O reads in the window");
      if (fills_in_window != 0) env.fail($sformatf("%0d misses in a stream of hits", fills_in_window));
      if (worst > 96)
        env.fail($sformatf("loaded hit took %0d cycles: core %0d %h REQ at %0d", worst, grant_core[worst_index],
                           grants[worst_index].req.line, grants[worst_index].req_cycle));
      if (io_worst > 96) env.fail($sformatf("loaded I/O read took %0d cycles: %s", io_worst, io_names[io_worst_index]));
      env.finish();
    endtask

    // MODEL COUNTEREXAMPLES
    function int count_snoops(int core, line_t la, longint from, longint to = -1);
      int count = 0;
      foreach (snoops_seen[i])
        if (snoops_seen[i].core == core && snoops_seen[i].line == la && snoops_seen[i].cycle >= from &&
            (to < 0 || snoops_seen[i].cycle <= to))
          count++;
      return count;
    endfunction

    function cl2_l1_request last_request(int core, line_t la);
      for (int i = env.agents[core].done.size() - 1; i >= 0; i--)
        if (env.agents[core].done[i].req.line == la) return env.agents[core].done[i];
      return null;
    endfunction

    task wait_state(int core, line_t la, mesi_t state);
      while (env.agents[core].get_state(la) != state) env.wait_cycles(1);
    endtask

    // Counterexample 1: two sharers of A from one merged fill, core 0
    // upgrades with CleanUnique while core 1 evicts, and core 0 is answered
    // with UpgradeAck. The arrays are compared with the L1s once it is quiet,
    // then core 1 reads the line core 0 has written. The Evict is swept over
    // the cycles around the CleanUnique, and the fill order of the two
    // readers is swapped halfway.
    task test_model_cex_1();
      int merged = 0, snooped = 0, crossed = 0, unsnooped = 0;
      int delays = arg("delays", 16);
      set_latency(40, 40);
      env.knobs.snoop_delay = 0;
      env.knobs.ack_delay = 0;
      start_monitor();
      bring_up();
      for (int order = 0; order < 2; order++) begin
        for (int delay = 0; delay < delays; delay++) begin
          line_t la = fresh_line(0, delay % geom.sets);
          int first = order == 0 ? 1 : 0;
          longint start = env.cycle;
          cl2_l1_request grant[2];
          cl2_l1_request upgrade;
          cl2_l1_request reread;
          int snoops_to_1;
          int crossings = env.model.stat_snoop_crossing;
          int snoop;

          // 1 ReadShared A, 0 ReadShared A, one fill, both DataShared
          load(first, la);
          env.wait_cycles(2);
          load(1 - first, la);
          // 0 CleanUnique A as soon as its grant is acknowledged
          store(0, la, 1);
          // 1 Evict A, delay cycles after its grant
          wait_state(1, la, MESI_S);
          env.wait_cycles(delay);
          evict(1, la);
          env.wait_idle();

          for (int c = 0; c < 2; c++) begin
            foreach (env.agents[c].done[i])
              if (env.agents[c].done[i].req.line == la && env.agents[c].done[i].req.opcode == CL2_REQ_READ_SHARED)
                grant[c] = env.agents[c].done[i];
            if (grant[c] == null) env.fail($sformatf("core %0d got no grant for %h", c, la));
          end
          if (grant[0].rsp_opcode == CL2_RSP_DATA_SHARED && grant[1].rsp_opcode == CL2_RSP_DATA_SHARED) merged++;
          upgrade = last_request(0, la);
          if (upgrade.req.opcode != CL2_REQ_CLEAN_UNIQUE || upgrade.rsp_opcode != CL2_RSP_UPGRADE_ACK)
            env.fail($sformatf("core 0 %s of %h answered %s, CleanUnique and UpgradeAck expected",
                               cl2_ref_model::req_name(upgrade.req.opcode), la,
                               cl2_ref_model::rsp_name(upgrade.rsp_opcode)));
          snoops_to_1 = count_snoops(1, la, start);
          if (snoops_to_1 > 1) env.fail($sformatf("core 1 got %0d snoops for %h", snoops_to_1, la));
          if (snoops_to_1 == 0) unsnooped++;
          else if (env.model.stat_snoop_crossing > crossings) crossed++;
          else snooped++;
          if (env.agents[0].get_state(la) != MESI_M || env.agents[1].get_state(la) != MESI_I)
            env.fail($sformatf("after the upgrade core 0 holds %h in %s and core 1 in %s", la,
                               env.agents[0].get_state(la).name(), env.agents[1].get_state(la).name()));

          // 0 check-inclusion A
          env.check_inclusion($sformatf("counterexample 1, order %0d, delay %0d", order, delay));

          // 0 store A, 1 ReadShared A, 0 gets SnpShared, 1 gets the new value
          store(0, la, 2);
          env.wait_idle();
          start = env.cycle;
          load(1, la, 2);
          env.wait_idle();
          reread = last_request(1, la);
          if (reread.rsp_opcode != CL2_RSP_DATA_SHARED)
            env.fail($sformatf("core 1 reread of %h answered %s", la, cl2_ref_model::rsp_name(reread.rsp_opcode)));
          snoop = first_event(snoops_seen, 0, la, start);
          if (count_snoops(0, la, start) != 1 || snoops_seen[snoop].opcode != 3'(CL2_SNP_SHARED))
            env.fail($sformatf("core 0 was not snooped once with SnpShared for %h", la));
          evict_all();
        end
      end
      $display("CEX1 %0d trials: both grants DataShared in %0d, core 1 snooped while holding %0d, %s", 2 * delays,
               merged, snooped, $sformatf("snoop crossing its Evict %0d, Evict ahead of the upgrade %0d", crossed,
                                          unsnooped));
      if (merged == 0) env.fail("no trial merged the two ReadShared misses, the sequence was not reproduced");
      if (crossed == 0) env.fail("no snoop crossed core 1's Evict, the sequence was not reproduced");
      env.finish();
    endtask

    // Counterexample 2: core 2's ReadUnique of A snoops core 1, which answers
    // SnpRespI, and the completion that makes core 2 the owner writes the
    // directory row. Core 0's ReadShared is sent a swept number of cycles
    // after the snoop response, so in some trial it reads the row one read
    // window behind the completion. Core 0 must snoop core 2, never core 1.
    task test_model_cex_2();
      int delays = arg("delays", 32);
      int low = 1 << 30, high = -(1 << 30);
      set_latency(20, 20);
      env.knobs.snoop_delay = 0;
      env.knobs.ack_delay = 0;
      start_monitor();
      bring_up();
      for (int round = 0; round < 2; round++) begin
        for (int delay = 0; delay < delays; delay++) begin
          line_t la = fresh_line(0, delay % geom.sets);
          longint start, answered;
          int answer;
          cl2_l1_request owner_grant, reader_grant;

          // 1 ReadShared A, fill, DataUnique
          load(1, la);
          env.wait_idle();
          if (last_request(1, la).rsp_opcode != CL2_RSP_DATA_UNIQUE)
            env.fail($sformatf("core 1 got no DataUnique for %h", la));

          // 2 ReadUnique A, 1 gets SnpInvalidate and answers SnpRespI
          start = env.cycle;
          store(2, la, round);
          do begin
            env.wait_cycles(1);
            answer = first_event(srsp_seen, 1, la, start);
          end while (answer < 0);
          answered = srsp_seen[answer].cycle;

          // 0 ReadShared A, delay cycles after the snoop response
          env.wait_cycles(delay);
          load(0, la, 3);
          env.wait_idle();

          owner_grant = last_request(2, la);
          reader_grant = last_request(0, la);
          if (owner_grant.rsp_opcode != CL2_RSP_DATA_UNIQUE)
            env.fail($sformatf("core 2 ReadUnique of %h answered %s", la,
                               cl2_ref_model::rsp_name(owner_grant.rsp_opcode)));
          if (reader_grant.rsp_opcode != CL2_RSP_DATA_SHARED)
            env.fail($sformatf("core 0 ReadShared of %h answered %s", la,
                               cl2_ref_model::rsp_name(reader_grant.rsp_opcode)));
          if (count_snoops(1, la, answered) != 0)
            env.fail($sformatf("core 1 snooped again for %h after its SnpRespI", la));
          if (count_snoops(2, la, start) != 1)
            env.fail($sformatf("core 2 got %0d snoops for %h, one SnpShared expected", count_snoops(2, la, start), la));
          $display("CEX2 %h delay %0d: core 0 REQ %0d cycles after core 2's first beat, core 0 first beat at +%0d",
                   la, delay, reader_grant.req_cycle - owner_grant.first_beat_cycle,
                   reader_grant.first_beat_cycle - reader_grant.req_cycle);
          if (reader_grant.req_cycle - owner_grant.first_beat_cycle < low)
            low = int'(reader_grant.req_cycle - owner_grant.first_beat_cycle);
          if (reader_grant.req_cycle - owner_grant.first_beat_cycle > high)
            high = int'(reader_grant.req_cycle - owner_grant.first_beat_cycle);
          evict_all();
        end
      end
      $display("CEX2 %0d trials, core 0 REQ from %0d to %0d cycles after core 2's first beat", 2 * delays, low, high);
      env.finish();
    endtask

    `include "dv/top/cl2_stream_tests.svh"
  endclass

endpackage
