package cl2_env_pkg;

  import cl2_ref_pkg::*;
  import cl2_axi_pkg::*;
  import cl2_l1_pkg::*;

  // I/O MASTER
  // Drives random bursts into the I/O slave port. This release answers every
  // read with ARLEN+1 zero beats of DECERR and every write with one DECERR B
  // after its last W beat.
  class cl2_io_burst;
    bit [5:0] id;
    int len;
    int beats;
  endclass

  class cl2_io_master;
    virtual cl2_axi_if vif;
    cl2_ref_model model;
    longint cycle;
    int reads_to_issue;
    int writes_to_issue;
    int ready_pct = 70;
    cl2_io_burst ar_current;
    cl2_io_burst aw_current;
    cl2_io_burst w_queue[$];
    cl2_io_burst w_current;
    cl2_io_burst reads[int];
    cl2_io_burst writes_sent[int];  // every W beat sent, B awaited
    int write_ids_open[int];
    int reads_done;
    int writes_done;
    longint first_ready_cycle = -1;

    function new(virtual cl2_axi_if vif, cl2_ref_model model);
      this.vif = vif;
      this.model = model;
      reset();
    endfunction

    virtual function void reset();
      ar_current = null;
      aw_current = null;
      w_queue.delete();
      w_current = null;
      reads.delete();
      writes_sent.delete();
      write_ids_open.delete();
      vif.arvalid = 0;
      vif.awvalid = 0;
      vif.wvalid = 0;
      vif.rready = 0;
      vif.bready = 0;
      first_ready_cycle = -1;
    endfunction

    virtual function bit idle();
      return reads_to_issue == 0 && writes_to_issue == 0 && ar_current == null && aw_current == null &&
          w_queue.size() == 0 && w_current == null && reads.num() == 0 && writes_sent.num() == 0;
    endfunction

    function void check(bit condition, string message);
      if (!condition) model.error({"I/O port: ", message});
    endfunction

    function cl2_io_burst new_burst(int base);
      cl2_io_burst burst = new();
      int tries = 0;
      do begin
        burst.id = 6'(base + $urandom_range(31));
        tries++;
      end while ((reads.exists(int'(burst.id)) || write_ids_open.exists(int'(burst.id))) && tries < 100);
      if (tries >= 100) return null;
      burst.len = $urandom_range(7);
      return burst;
    endfunction

    virtual function void drive(longint now);
      cycle = now;
      if (ar_current == null && reads_to_issue > 0 && $urandom_range(3) == 0) begin
        ar_current = new_burst(0);
        if (ar_current != null) begin
          vif.araddr = {$urandom(), $urandom()} & 44'hFFF_FFFF_FFE0;
          vif.arid = ar_current.id;
          vif.arlen = 8'(ar_current.len);
          vif.arsize = 3'd5;
          vif.arburst = 2'b01;
          vif.arlock = 0;
          vif.arcache = 4'b0011;
          vif.arprot = 0;
        end
      end
      vif.arvalid = (ar_current != null);
      if (aw_current == null && writes_to_issue > 0 && $urandom_range(3) == 0) begin
        aw_current = new_burst(32);
        if (aw_current != null) begin
          write_ids_open[int'(aw_current.id)] = 1;
          vif.awaddr = {$urandom(), $urandom()} & 44'hFFF_FFFF_FFE0;
          vif.awid = aw_current.id;
          vif.awlen = 8'(aw_current.len);
          vif.awsize = 3'd5;
          vif.awburst = 2'b01;
          vif.awlock = 0;
          vif.awcache = 4'b0011;
          vif.awprot = 0;
        end
      end
      vif.awvalid = (aw_current != null);
      if (w_current == null && w_queue.size() > 0) w_current = w_queue.pop_front();
      vif.wvalid = (w_current != null) && $urandom_range(99) < 80;
      if (w_current != null) begin
        vif.wdata = {8{$urandom()}};
        vif.wstrb = '1;
        vif.wlast = (w_current.beats == w_current.len);
      end
      vif.rready = $urandom_range(99) < ready_pct;
      vif.bready = $urandom_range(99) < ready_pct;
    endfunction

    virtual function void sample(bit in_reset);
      if (in_reset) begin
        check(!vif.arready && !vif.awready && !vif.wready, "ready high in reset");
        return;
      end
      if (first_ready_cycle < 0 && (vif.arready || vif.awready || vif.wready)) first_ready_cycle = cycle;

      if (vif.arvalid && vif.arready) begin
        reads[int'(ar_current.id)] = ar_current;
        ar_current = null;
        reads_to_issue--;
      end
      if (vif.awvalid && vif.awready) begin
        w_queue.push_back(aw_current);
        aw_current = null;
        writes_to_issue--;
      end
      if (vif.wvalid && vif.wready) begin
        w_current.beats++;
        if (w_current.beats > w_current.len) begin
          writes_sent[int'(w_current.id)] = w_current;
          w_current = null;
        end
      end

      if (vif.rvalid && vif.rready) begin
        if (!reads.exists(int'(vif.rid))) check(0, $sformatf("R with unknown RID %0d", vif.rid));
        else begin
          cl2_io_burst burst = reads[int'(vif.rid)];
          check(vif.rresp == 2'b11, $sformatf("RRESP %0d, DECERR expected", vif.rresp));
          check(vif.rdata == 0, "R data not zero");
          check(vif.rlast == (burst.beats == burst.len),
                $sformatf("RLAST %0d on beat %0d of %0d", vif.rlast, burst.beats, burst.len + 1));
          burst.beats++;
          if (vif.rlast || burst.beats > burst.len) begin
            reads.delete(int'(vif.rid));
            reads_done++;
          end
        end
      end
      if (vif.bvalid && vif.bready) begin
        if (!writes_sent.exists(int'(vif.bid)))
          check(0, $sformatf("B for BID %0d before its last W beat or never written", vif.bid));
        else begin
          check(vif.bresp == 2'b11, $sformatf("BRESP %0d, DECERR expected", vif.bresp));
          writes_sent.delete(int'(vif.bid));
          write_ids_open.delete(int'(vif.bid));
          writes_done++;
        end
      end
    endfunction
  endclass

  // MEMORY AS OF B
  // Memory as an agent outside the L2 sees it. A write counts from the cycle
  // of its B, and a write answered SLVERR or DECERR is lost. The memory
  // model itself takes the data at the last W beat.
  class cl2_seen_write;
    int port;
    bit [5:0] id;
    line_t line;
    line_data_t data;
    int beats;
    longint offered = -1;  // first cycle of its AWVALID
    longint last_w = -1;
    longint b_cycle = -1;
    bit [1:0] resp;
  endclass

  class cl2_b_memory;
    cl2_axi_memory mems[2];
    longint cycle;
    int b_delay[2];  // cycles from the last W beat before its B may go out
    bit [1:0] forced_resp[line_t];  // answer for the next write of a line
    longint aw_since[2] = '{-1, -1};
    cl2_seen_write w_order[2][$];
    cl2_seen_write open[2][int];
    cl2_seen_write done[line_t][$];  // writes that memory took, in B order
    cl2_seen_write answered[$];  // recent writes with their B, errors included
    bit lost[line_t];  // the last write of the line was answered with an error
    int history_limit = 512;
    int writes_answered;
    int errors_forced;

    function new(cl2_axi_memory mems[2]);
      this.mems = mems;
    endfunction

    // A write with all its W beats in keeps its data, as in the memory model
    function void reset();
      foreach (open[p]) foreach (open[p][id]) if (open[p][id].beats == 2) begin
        open[p][id].b_cycle = cycle;
        done[open[p][id].line].push_back(open[p][id]);
      end
      foreach (open[p]) begin
        open[p].delete();
        w_order[p].delete();
        aw_since[p] = -1;
      end
      forced_resp.delete();
    endfunction

    function line_data_t value(line_t la, longint earlier_than = -1);
      if (done.exists(la))
        for (int i = done[la].size() - 1; i >= 0; i--)
          if (earlier_than < 0 || done[la][i].b_cycle < earlier_than) return done[la][i].data;
      return cl2_ref_model::initial_data(la);
    endfunction

    function longint last_b(line_t la);
      longint found = -1;
      foreach (answered[i]) if (answered[i].line == la) found = answered[i].b_cycle;
      return found;
    endfunction

    // Writes offered before cycle end_cycle that had no B before it
    function void late(longint end_cycle, ref cl2_seen_write found[$]);
      found.delete();
      foreach (mems[p]) begin
        if (aw_since[p] >= 0 && aw_since[p] < end_cycle) begin
          cl2_seen_write offer = new();
          offer.port = p;
          offer.id = mems[p].vif.awid;
          offer.line = line_t'(mems[p].vif.awaddr >> 6);
          offer.offered = aw_since[p];
          found.push_back(offer);
        end
        foreach (open[p][id]) if (open[p][id].offered < end_cycle) found.push_back(open[p][id]);
      end
      foreach (answered[i])
        if (answered[i].offered < end_cycle && answered[i].b_cycle >= end_cycle) found.push_back(answered[i]);
    endfunction

    // Runs after the memory model has driven its outputs
    function void gate(int port, longint now);
      cl2_axi_memory mem = mems[port];
      cl2_seen_write write;
      if (!mem.vif.bvalid || !open[port].exists(int'(mem.vif.bid))) return;
      write = open[port][int'(mem.vif.bid)];
      if (b_delay[port] > 0 && (write.last_w < 0 || now < write.last_w + b_delay[port])) begin
        mem.vif.bvalid = 0;
        return;
      end
      if (forced_resp.exists(write.line)) mem.vif.bresp = forced_resp[write.line];
    endfunction

    function void sample(longint now);
      cycle = now;
      foreach (mems[p]) begin
        virtual cl2_axi_if vif = mems[p].vif;
        cl2_seen_write write;
        if (!mems[p].serves_banks) continue;

        // B
        if (vif.bvalid && vif.bready && open[p].exists(int'(vif.bid))) begin
          write = open[p][int'(vif.bid)];
          open[p].delete(int'(vif.bid));
          write.b_cycle = cycle;
          write.resp = vif.bresp;
          if (forced_resp.exists(write.line)) begin
            forced_resp.delete(write.line);
            errors_forced++;
          end
          if (write.resp[1]) lost[write.line] = 1;
          else begin
            lost.delete(write.line);
            done[write.line].push_back(write);
            if (done[write.line].size() > 8) void'(done[write.line].pop_front());
          end
          answered.push_back(write);
          if (answered.size() > history_limit) void'(answered.pop_front());
          writes_answered++;
        end

        // AW
        if (vif.awvalid && aw_since[p] < 0) aw_since[p] = cycle;
        if (vif.awvalid && vif.awready) begin
          write = new();
          write.port = p;
          write.id = vif.awid;
          write.line = line_t'(vif.awaddr >> 6);
          write.offered = aw_since[p];
          aw_since[p] = -1;
          w_order[p].push_back(write);
          open[p][int'(vif.awid)] = write;
        end

        // W
        if (vif.wvalid && vif.wready && w_order[p].size() > 0) begin
          write = w_order[p][0];
          write.data[write.beats*256+:256] = vif.wdata;
          write.beats++;
          if (write.beats == 2) begin
            write.last_w = cycle;
            void'(w_order[p].pop_front());
          end
        end
      end
    endfunction
  endclass

  // FILL ERRORS BY BEAT
  // Answers the R beats of chosen lines with the given codes, first beat in
  // bits 1:0. The memory model sees the code on the port as usual.
  class cl2_fill_errors;
    cl2_axi_memory mems[2];
    bit [3:0] codes[line_t];
    int fills_answered;

    function new(cl2_axi_memory mems[2]);
      this.mems = mems;
    endfunction

    function void reset();
      codes.delete();
    endfunction

    function void gate(int port);
      cl2_axi_memory mem = mems[port];
      if (!mem.vif.rvalid || mem.current == null || !codes.exists(mem.current.line)) return;
      mem.vif.rresp = codes[mem.current.line][2*mem.current.beat+:2];
    endfunction

    function void sample();
      foreach (mems[p]) begin
        cl2_axi_memory mem = mems[p];
        if (!mem.serves_banks || !mem.vif.rvalid || !mem.vif.rready || mem.current == null) continue;
        if (mem.current.beat == 1 && codes.exists(mem.current.line)) begin
          codes.delete(mem.current.line);
          fills_answered++;
        end
      end
    endfunction
  endclass

  // APB DRIVER
  class cl2_apb_driver;
    virtual cl2_apb_if vif;
    cl2_ref_model model;
    bit trace;
    longint release_time;

    function new(virtual cl2_apb_if vif, cl2_ref_model model);
      this.vif = vif;
      this.model = model;
      vif.psel = 0;
      vif.penable = 0;
      vif.pwrite = 0;
      vif.paddr = 0;
      vif.pwdata = 0;
      vif.pstrb = 0;
      vif.pprot = 0;
      trace = $test$plusargs("trace_apb");
    endfunction

    task automatic access(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                          output bit slverr, input bit [3:0] strobe = 4'hF);
      bit ready;
      int waits = 0;
      int counter_waits = (addr[11:10] == 2'b01) ? 1 : 0;
      @(negedge vif.clk);
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = wdata;
      vif.pstrb = write ? strobe : 4'h0;
      vif.pprot = 0;
      @(negedge vif.clk);
      vif.penable = 1;
      do begin
        #4;
        ready = vif.pready;
        rdata = vif.prdata;
        slverr = vif.pslverr;
        // Offsets 0x400 to 0x7FF answer after one wait state, all others at
        // once. PREADY may stay low until cycle R, at most three edges after
        // release, and a counter offset's wait state comes after that.
        if (!ready && waits >= counter_waits && $time / 10 > release_time + 3 + counter_waits)
          model.error($sformatf("APB %h: PREADY low after %0d wait states", addr, waits));
        if (ready && waits < counter_waits)
          model.error($sformatf("APB %h: PREADY high without the counter wait state", addr));
        waits++;
        if (trace) $display("[%0d] APB %s %h data %h slverr %0d", $time / 10, write ? "write" : "read", addr,
                            write ? wdata : rdata, slverr);
        @(negedge vif.clk);
      end while (!ready);
      vif.psel = 0;
      vif.penable = 0;
    endtask

    task automatic read(bit [11:0] addr, output bit [31:0] rdata, input bit expect_error = 0);
      bit slverr;
      access(0, addr, 0, rdata, slverr);
      if (slverr != expect_error) model.error($sformatf("APB read %h: PSLVERR %0d", addr, slverr));
    endtask

    task automatic write(bit [11:0] addr, bit [31:0] wdata, input bit expect_error = 0, input bit [3:0] strobe = 4'hF);
      bit [31:0] unused;
      bit slverr;
      access(1, addr, wdata, unused, slverr, strobe);
      if (slverr != expect_error) model.error($sformatf("APB write %h: PSLVERR %0d", addr, slverr));
    endtask
  endclass

  // REGISTER OFFSETS
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_VERSION = 12'h004;
  localparam bit [11:0] REG_BUILD = 12'h008;
  localparam bit [11:0] REG_STATUS = 12'h00C;
  localparam bit [11:0] REG_INT_STATUS = 12'h010;
  localparam bit [11:0] REG_INT_ENABLE = 12'h014;
  localparam bit [11:0] REG_PART_MASK_CORE = 12'h020;
  localparam bit [11:0] REG_PART_MASK_IO = 12'h040;
  localparam bit [11:0] REG_ERR_INFO = 12'h080;
  localparam bit [11:0] REG_ERR_ADDR_LO = 12'h084;
  localparam bit [11:0] REG_ERR_ADDR_HI = 12'h088;
  localparam bit [11:0] REG_ERR_CLEAR = 12'h08C;
  localparam bit [11:0] REG_CNT_BUS_ERR = 12'h098;

  string passed_message = "";

  class cl2_build;
    int banks;
    int sets;
    bit has_prefetch;
    bit has_atomics;
    bit has_io;
    bit has_ecc;
    bit has_counters;
  endclass

  // ENVIRONMENT
  class cl2_env;
    virtual cl2_sys_if sys;
    cl2_build build;
    cl2_geometry geom;
    cl2_ref_model model;
    cl2_invariant_checker invariants;
    cl2_l1_knobs knobs;
    cl2_l1_agent agents[CL2_NCORE];
    cl2_snoop_board snoop_board;
    cl2_axi_memory mems[2];
    cl2_b_memory memory_at_b;
    cl2_fill_errors fill_errors;
    cl2_io_master io;
    cl2_apb_driver apb;

    longint cycle;
    longint watchdog = 300000;
    longint stall_limit = 30000;
    longint last_progress;
    bit in_reset;
    int reset_cycles;
    bit core_ready[CL2_NCORE];
    longint init_zero_cycle = -1;  // last STATUS read with INIT_DONE low
    string test_name;
    string late_failure = "";  // missed targets, failed after the end checks

    // INCLUSION CHECK STATE
    typedef enum {
      INCL_IDLE,
      INCL_REQUESTED,
      INCL_CAPTURING
    } incl_state_t;
    incl_state_t incl_state;
    string incl_where;
    mesi_t incl_held[CL2_NCORE][line_t];  // L1 states when the arrays were read
    int incl_quiet = 100;  // idle cycles before the arrays are read
    int incl_checks;

    function new(string test_name, cl2_build build, virtual cl2_sys_if sys, virtual cl2_core_if cores[CL2_NCORE],
                 virtual cl2_axi_if mem_ports[2], virtual cl2_axi_if io_port, virtual cl2_apb_if apb_port);
      this.test_name = test_name;
      this.build = build;
      this.sys = sys;
      geom = new(build.banks, build.sets);
      model = new(geom);
      invariants = new(model);
      knobs = new();
      void'($value$plusargs("early_srsp=%d", knobs.early_srsp_pct));
      void'($value$plusargs("early_srsp_meet=%d", knobs.early_srsp_meet));
      snoop_board = new();
      foreach (agents[c]) begin
        agents[c] = new(c, cores[c], model, invariants, knobs);
        agents[c].board = snoop_board;
      end
      begin
        int traced;
        if ($value$plusargs("trace_core=%d", traced)) agents[traced].trace = 1;
      end
      foreach (mems[p]) mems[p] = new(mem_ports[p], p, build.banks > p, model);
      memory_at_b = new(mems);
      fill_errors = new(mems);
      io = new(io_port, model);
      apb = new(apb_port, model);
      foreach (core_ready[c]) core_ready[c] = 1;
      void'($value$plusargs("watchdog=%d", watchdog));
      sys.rst_n = 0;
    endfunction

    function void fail(string reason);
      $display("[%0d] TEST FAILED: %s", cycle, reason);
      $fatal(1, "%s failed", test_name);
    endfunction

    // A missed target fails the test in finish(), so that the data and
    // inclusion checks still run after it.
    function void fail_at_end(string reason);
      $display("[%0d] missed target: %s", cycle, reason);
      late_failure = late_failure == "" ? reason : {late_failure, "; ", reason};
    endfunction

    // CYCLE LOOP
    task run();
      forever begin
        @(negedge sys.clk);
        cycle++;
        model.tick(cycle);
        // L1 states are taken before the agents act, and the arrays are read
        // at the next edge, so both sides show the same moment.
        if (incl_state == INCL_REQUESTED) begin
          foreach (agents[c]) incl_held[c] = agents[c].state;
          l2_view.ways.delete();
          for (int b = 0; b < build.banks; b++) l2_view.capture[b] = 1;
          incl_state = INCL_CAPTURING;
        end
        foreach (agents[c]) begin
          agents[c].vif.link_core_ready = core_ready[c];
          agents[c].drive(cycle);
        end
        foreach (mems[p])
          if (!in_reset) begin
            mems[p].drive(cycle);
            memory_at_b.gate(p, cycle);
            fill_errors.gate(p);
          end
        if (!in_reset) io.drive(cycle);

        #4;
        foreach (agents[c]) agents[c].sample(cycle);
        if (!in_reset) begin
          memory_at_b.sample(cycle);
          fill_errors.sample();
        end
        foreach (mems[p]) mems[p].sample(in_reset);
        io.sample(in_reset);
        check_cycle();
      end
    endtask

    // Outputs at their reset values while the block is in reset
    function void check_reset_outputs();
      foreach (agents[c]) begin
        cl2_l1_agent agent = agents[c];
        if (agent.vif.link_l2_ready || agent.vif.req_credit || agent.vif.srsp_credit || agent.vif.ack_credit ||
            agent.vif.rsp_valid || agent.vif.snp_valid)
          model.error($sformatf("core %0d port outputs not at reset values in reset", c));
      end
      foreach (mems[p])
        if (mems[p].vif.arvalid || mems[p].vif.awvalid || mems[p].vif.wvalid)
          model.error($sformatf("AXI port %0d valid high in reset", p));
      if (apb.vif.pready || apb.vif.pslverr || sys.irq) model.error("APB outputs or irq high in reset");
    endfunction

    function void check_cycle();
      mesi_t states[CL2_NCORE];
      if (in_reset) reset_cycles++;
      else reset_cycles = 0;
      if (reset_cycles > 2) check_reset_outputs();
      while (invariants.touched.size() > 0) begin
        line_t la = invariants.touched.pop_front();
        foreach (agents[c]) states[c] = agents[c].get_state(la);
        invariants.check(la, states);
      end
      if (cycle % 256 == 0) model.check_backinv(0);
      if (incl_state == INCL_CAPTURING && !l2_view.busy()) begin
        compare_inclusion();
        incl_state = INCL_IDLE;
      end
      foreach (agents[c]) if (agents[c].vif.rsp_valid || agents[c].vif.snp_valid) last_progress = cycle;
      if (model.errors > 0) fail(model.first_error);
      if (cycle > watchdog) fail($sformatf("watchdog: %0d cycles", watchdog));
      if (!all_idle() && cycle - last_progress > stall_limit) begin
        foreach (agents[c]) if (!agents[c].idle()) agents[c].dump();
        foreach (mems[p])
          $display("AXI port %0d: reads waiting %0d, writes waiting %0d, B waiting %0d", p, mems[p].reads.size(),
                   mems[p].writes.size(), mems[p].responses.size());
        fail($sformatf("no response or snoop for %0d cycles with work outstanding", stall_limit));
      end
      if (all_idle()) last_progress = cycle;
    endfunction

    function bit all_idle();
      foreach (agents[c]) if (!agents[c].idle()) return 0;
      foreach (mems[p]) if (!mems[p].idle()) return 0;
      return io.idle();
    endfunction

    // INCLUSION
    // Every L1 copy must be in the tags with a matching directory entry, and
    // every directory entry must name only cores whose L1 holds the line in
    // the named state. An L1 never drops a line silently, so at a quiescent
    // point the directory is exact. A clean entry with no L1 copy in M must
    // also hold what memory holds.
    function string dir_text(bit [CL2_DIR_W-1:0] dir);
      return $sformatf("dirty %0d sharers %b owner %0d valid %0d", dir[CL2_DIR_DIRTY],
                       dir[CL2_DIR_SHARER_LSB+:CL2_NCORE], dir[CL2_DIR_OWNER_LSB+:3], dir[CL2_DIR_OWNER_V]);
    endfunction

    function void compare_inclusion();
      cl2_l2_way in_tags[line_t];
      int copies = 0;
      int holders = 0;
      string where = {"inclusion ", incl_where, ": "};

      // Tags
      foreach (l2_view.ways[i]) begin
        cl2_l2_way entry = l2_view.ways[i];
        line_t la = geom.line_of(entry.bank, entry.set, entry.tag);
        bit [CL2_DIR_W-1:0] dir = entry.dir;
        if (in_tags.exists(la))
          model.error($sformatf("%sline %h in bank %0d set %0d ways %0d and %0d", where, la, entry.bank, entry.set,
                                in_tags[la].way, entry.way));
        in_tags[la] = entry;
        if (dir[CL2_DIR_OWNER_V] && dir[CL2_DIR_SHARER_LSB+:CL2_NCORE] != 0)
          model.error($sformatf("%sline %h has an owner and sharers (%s)", where, la, dir_text(dir)));
      end

      // L1 copies against the directory
      foreach (incl_held[c]) begin
        foreach (incl_held[c][la]) begin
          mesi_t held = incl_held[c][la];
          bit [CL2_DIR_W-1:0] dir;
          bit listed;
          copies++;
          if (!in_tags.exists(la)) begin
            model.error($sformatf("%score %0d holds %h in %s, the line is in no tag of bank %0d set %0d", where, c, la,
                                  held.name(), geom.bank_of(la), geom.set_of(la)));
            continue;
          end
          dir = in_tags[la].dir;
          if (held == MESI_S) listed = dir[CL2_DIR_SHARER_LSB+c] && !dir[CL2_DIR_OWNER_V];
          else listed = dir[CL2_DIR_OWNER_V] && dir[CL2_DIR_OWNER_LSB+:3] == 3'(c);
          if (!listed)
            model.error($sformatf("%score %0d holds %h in %s, directory way %0d has %s", where, c, la, held.name(),
                                  in_tags[la].way, dir_text(dir)));
        end
      end

      // Directory holders against the L1s
      foreach (in_tags[la]) begin
        bit [CL2_DIR_W-1:0] dir = in_tags[la].dir;
        bit modified = 0;
        foreach (incl_held[c]) if (incl_held[c].exists(la) && incl_held[c][la] == MESI_M) modified = 1;
        if (dir[CL2_DIR_OWNER_V]) begin
          int owner = int'(dir[CL2_DIR_OWNER_LSB+:3]);
          mesi_t held = incl_held[owner].exists(la) ? incl_held[owner][la] : MESI_I;
          holders++;
          if (!(held inside {MESI_E, MESI_M}))
            model.error($sformatf("%sdirectory names core %0d owner of %h (%s), its L1 holds %s", where, owner, la,
                                  dir_text(dir), held.name()));
        end
        for (int c = 0; c < CL2_NCORE; c++) begin
          if (dir[CL2_DIR_SHARER_LSB+c]) begin
            mesi_t held = incl_held[c].exists(la) ? incl_held[c][la] : MESI_I;
            holders++;
            if (held != MESI_S)
              model.error($sformatf("%sdirectory names core %0d sharer of %h (%s), its L1 holds %s", where, c, la,
                                    dir_text(dir), held.name()));
          end
        end
        if (!dir[CL2_DIR_DIRTY] && !modified && model.memory_value(la) != model.latest(la))
          model.error($sformatf("%sline %h is clean in the L2 (%s), memory is older than the last store", where, la,
                                dir_text(dir)));
      end

      incl_checks++;
      $display("[%0d] %s%0d lines in the tags, %0d L1 copies, %0d directory holders", cycle, where, in_tags.num(),
               copies, holders);
    endfunction

    // Waits until nothing is in flight anywhere, then reads the arrays. The
    // spontaneous evictions and stray snoop responses of the L1s are held
    // off meanwhile.
    task check_inclusion(string where);
      int quiet = 0;
      int evict_permille = knobs.evict_permille;
      int early_srsp_pct = knobs.early_srsp_pct;
      if (!l2_view.bound) fail("no inclusion checker is bound into the testbench");
      knobs.evict_permille = 0;
      knobs.early_srsp_pct = 0;
      while (quiet < incl_quiet) begin
        wait_cycles(1);
        quiet = all_idle() ? quiet + 1 : 0;
      end
      // A stray is dropped with its credit returned
      if (early_srsp_pct > 0)
        foreach (agents[c])
          if (agents[c].link_up && agents[c].srsp_credits != CL2_SRSP_CREDITS)
            model.error($sformatf("core %0d holds %0d of its %0d SRSP credits with nothing in flight (%s)", c,
                                  agents[c].srsp_credits, CL2_SRSP_CREDITS, where));
      incl_where = where;
      incl_state = INCL_REQUESTED;
      do wait_cycles(1); while (incl_state != INCL_IDLE);
      knobs.evict_permille = evict_permille;
      knobs.early_srsp_pct = early_srsp_pct;
    endtask

    // SEQUENCING
    task wait_cycles(int count);
      repeat (count) @(negedge sys.clk);
    endtask

    task wait_idle();
      do wait_cycles(1); while (!all_idle());
      wait_cycles(4);
    endtask

    task wait_credits();
      bit ready;
      do begin
        wait_cycles(1);
        ready = 1;
        foreach (agents[c]) if (core_ready[c] && agents[c].req_credits < CL2_REQ_CREDITS) ready = 0;
      end while (!ready);
    endtask

    task start(int reset_cycles = 8);
      in_reset = 1;
      sys.rst_n = 0;
      foreach (mems[p]) mems[p].reset();
      memory_at_b.reset();
      fill_errors.reset();
      io.reset();
      wait_cycles(reset_cycles);
      sys.rst_n = 1;
      in_reset = 0;
      apb.release_time = $time / 10;
      if (apb.trace) $display("[%0d] reset released", $time / 10);
    endtask

    // Reset of the block with everything in flight. Memory keeps what was
    // written, the cache content and every transaction are lost.
    task reset_block(int hold);
      @(negedge sys.clk);
      in_reset = 1;
      sys.rst_n = 0;
      foreach (mems[p]) mems[p].reset();
      memory_at_b.reset();
      fill_errors.reset();
      io.reset();
      model.reset();
      foreach (agents[c]) agents[c].drop_all();
      wait_cycles(hold);
      sys.rst_n = 1;
      in_reset = 0;
      apb.release_time = $time / 10;
      last_progress = cycle;
    endtask

    task write_masks(bit [15:0] mask);
      for (int c = 0; c < CL2_NCORE; c++) apb.write(REG_PART_MASK_CORE + 12'(4 * c), {16'h0, mask});
    endtask

    // Every L1 gives up its lines, then each touched line is read back
    // through the L2 and compared with the latest value.
    task flush_and_read_back();
      line_t touched[$];
      int core = 0;
      wait_idle();
      foreach (agents[c]) foreach (agents[c].state[la]) agents[c].push(l1_op(OP_EVICT, la));
      wait_idle();
      foreach (model.lines[la]) touched.push_back(la);
      foreach (touched[i]) begin
        for (int w = 0; w < WORDS; w++) agents[core].push(l1_op(OP_LOAD, touched[i], w));
        agents[core].push(l1_op(OP_EVICT, touched[i]));
        core = (core + 1) % CL2_NCORE;
        if (i % 32 == 31) wait_idle();
      end
      wait_idle();
      $display("readback of %0d lines done", touched.size());
    endtask

    task finish(bit read_back = 1);
      foreach (mems[p]) begin
        mems[p].fill_error_pct = 0;
        mems[p].write_error_pct = 0;
      end
      if (read_back) begin
        check_inclusion("before read-back");
        flush_and_read_back();
      end
      check_inclusion("end of test");
      model.final_check();
      model.report();
      foreach (mems[p])
        $display("AXI port %0d fills=%0d writes=%0d fill_errors=%0d write_errors=%0d max_reads_in_flight=%0d", p,
                 mems[p].fills, mems[p].writes_done, mems[p].fill_errors_injected, mems[p].write_errors_injected,
                 mems[p].max_reads_in_flight);
      if (model.errors > 0) fail(model.first_error);
      if (late_failure != "") begin
        $display("[%0d] end checks passed", cycle);
        fail(late_failure);
      end
      // Printed from the final block, after the simulator's own $finish line
      passed_message = $sformatf("[%0d] %s: TEST PASSED", cycle, test_name);
      $finish;
    endtask

    // TRAFFIC
    function void make_pool(ref line_t pool[$], input int count, int sets_used, int banks_used, int tag_base = 1);
      bit seen[line_t];
      pool.delete();
      while (pool.size() < count) begin
        int bank = $urandom_range(banks_used - 1);
        int set = $urandom_range(sets_used - 1);
        line_t la = geom.line_of(bank, set, longint'(tag_base + $urandom_range(4095)));
        if (seen.exists(la)) continue;
        seen[la] = 1;
        pool.push_back(la);
      end
    endfunction

    task random_traffic(line_t pool[$], int ops_per_core, int store_pct = 35, int evict_pct = 8, int amo_pct = 0);
      int issued[CL2_NCORE];
      bit more;
      do begin
        more = 0;
        foreach (agents[c]) begin
          if (issued[c] >= ops_per_core) continue;
          more = 1;
          if (agents[c].ops.size() < 3 && $urandom_range(1) == 0) begin
            int roll = $urandom_range(99);
            line_t la = pool[$urandom_range(pool.size() - 1)];
            int word = $urandom_range(WORDS - 1);
            op_kind_t kind = OP_LOAD;
            if (roll < amo_pct) kind = OP_AMO;
            else if (roll < amo_pct + evict_pct) kind = OP_EVICT;
            else if (roll < amo_pct + evict_pct + store_pct) kind = OP_STORE;
            agents[c].push(l1_op(kind, la, word));
            issued[c]++;
          end
        end
        wait_cycles(1);
      end while (more);
    endtask
  endclass

endpackage
