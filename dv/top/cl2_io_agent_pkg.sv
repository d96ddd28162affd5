package cl2_io_agent_pkg;

  import cl2_ref_pkg::*;
  import cl2_env_pkg::*;
  import cl2_top_tests_pkg::cl2_side_load;

  localparam bit [1:0] AXI_FIXED = 2'b00;
  localparam bit [1:0] AXI_INCR = 2'b01;
  localparam bit [1:0] AXI_WRAP = 2'b10;
  localparam bit [1:0] AXI_OKAY = 2'b00;
  localparam bit [1:0] AXI_EXOKAY = 2'b01;
  localparam bit [1:0] AXI_SLVERR = 2'b10;
  localparam bit [1:0] AXI_DECERR = 2'b11;

  // BURST
  class cl2_io_xfer;
    bit write;
    bit [5:0] id;
    bit [43:0] addr;
    bit [7:0] len;
    bit [2:0] size;
    bit [1:0] burst;
    bit lock;
    bit [3:0] cache = 4'b0011;
    bit [2:0] prot;
    bit [255:0] data[$];  // W data to send, or R data received
    bit [31:0] strb[$];
    bit [1:0] resp[$];  // per R beat, or the B
    int beats;  // W beats sent or R beats taken
    longint queued = -1;
    longint offered = -1;  // AxVALID first high
    longint addressed = -1;
    longint first_beat = -1;  // first R beat taken
    longint finished = -1;
    int serial;
    int burst_no;  // write burst number in the model
    bit [1:0] expected_resp;  // checked unless check_resp is clear
    bit check_resp = 1;
    line_data_t run_data;
    bit [63:0] run_strobes;
    bit w_queued;  // its W beats may go out
    bit wlast_random;  // WLAST on random beats, for a port that counts beats by AWLEN
    int aw_lag = -1;  // W first, AWVALID this many cycles after the burst's W may start
    int w_lag;  // first WVALID no earlier than this many cycles after the AW handshake
    int w_gap;  // WVALID low for this many cycles after each beat
    longint w_from;  // next W beat not before this cycle
    int w_before_aw;  // W beats taken before the AW handshake
    bit failure_known;  // an error B means that every line was left unchanged
    int fill_errors_at[line_t];  // failed fills of each line before the burst could reach it

    function int bytes();
      return 1 << size;
    endfunction

    function int count();
      return int'(len) + 1;
    endfunction

    // Address of beat n, as the AXI4 burst rules give it
    function bit [43:0] beat_addr(int n);
      bit [43:0] aligned = addr & ~44'(bytes() - 1);
      case (burst)
        AXI_FIXED: return addr;
        AXI_WRAP: begin
          bit [43:0] total = 44'(bytes() * count());
          bit [43:0] base = addr & ~(total - 1);
          return base + ((addr - base + 44'(n * bytes())) % total);
        end
        default: return (n == 0) ? addr : aligned + 44'(n * bytes());
      endcase
    endfunction

    // Byte lanes of beat n on the 32-byte bus
    function bit [31:0] lanes(int n);
      bit [43:0] at = beat_addr(n);
      int low = int'(at % 32);
      int high = int'((at & ~44'(bytes() - 1)) % 32) + bytes() - 1;
      bit [31:0] mask = 0;
      for (int b = low; b <= high; b++) mask[b] = 1;
      return mask;
    endfunction

    // Served by the coherent port; anything else gets SLVERR and no access
    function bit legal();
      bit [43:0] start = addr & ~44'(bytes() - 1);
      if (burst == AXI_FIXED || burst == 2'b11 || size > 5) return 0;
      if (burst == AXI_WRAP) return (len == 1 || len == 3 || len == 7 || len == 15) && addr % bytes() == 0;
      return (start % 4096) + 44'(count() * bytes()) <= 4096;
    endfunction

    function string describe();
      string kind = "read";
      if (write) kind = "write";
      if (lock) kind = {"exclusive ", kind};
      return $sformatf("%s id %0d addr %h len %0d size %0d burst %0d", kind, id, addr, len, size, burst);
    endfunction
  endclass

  // GENERATION
  // Legal AXI4 bursts: WRAP of 2, 4, 8 or 16 aligned beats, FIXED of up to
  // 16 beats, INCR of up to 256 beats that stays inside its 4 KB page.
  class cl2_io_gen;
    int narrow_pct = 30;
    int partial_pct = 30;
    int fixed_pct = 10;
    int wrap_pct = 25;
    int max_beats = 8;
    int illegal_pct = 0;  // bursts the coherent port refuses, besides FIXED
    int stray_strobe_pct = 10;  // strobes outside the lanes of a beat

    function bit [43:0] line_addr(line_t la);
      return {la, 6'b0};
    endfunction

    function void fill_write(cl2_io_xfer xfer);
      xfer.data.delete();
      xfer.strb.delete();
      for (int n = 0; n < xfer.count(); n++) begin
        bit [31:0] mask = xfer.lanes(n);
        if ($urandom_range(99) < partial_pct) mask &= $urandom();
        if ($urandom_range(99) < stray_strobe_pct) mask |= $urandom() & ~xfer.lanes(n);
        xfer.data.push_back({$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
        xfer.strb.push_back(mask);
      end
    endfunction

    // A burst that starts in the given line
    function cl2_io_xfer make(bit write, line_t la, bit [5:0] id);
      cl2_io_xfer xfer = new();
      int roll = $urandom_range(99);
      int page_left;
      xfer.write = write;
      xfer.id = id;
      xfer.size = ($urandom_range(99) < narrow_pct) ? 3'($urandom_range(4)) : 3'd5;
      xfer.addr = line_addr(la) + 44'($urandom_range(63));
      if (roll < wrap_pct) begin
        xfer.burst = AXI_WRAP;
        xfer.len = 8'((2 << $urandom_range(3)) - 1);
        xfer.addr &= ~44'(xfer.bytes() - 1);
      end else if (roll < wrap_pct + fixed_pct) begin
        xfer.burst = AXI_FIXED;
        xfer.len = 8'($urandom_range(max_beats < 16 ? max_beats - 1 : 15));
      end else begin
        xfer.burst = AXI_INCR;
        page_left = (4096 - int'((xfer.addr & ~44'(xfer.bytes() - 1)) % 4096)) / xfer.bytes();
        xfer.len = 8'($urandom_range((page_left < max_beats ? page_left : max_beats) - 1));
      end
      if ($urandom_range(99) < illegal_pct) make_illegal(xfer);
      if (write) fill_write(xfer);
      return xfer;
    endfunction

    function void make_illegal(cl2_io_xfer xfer);
      case ($urandom_range(4))
        0: xfer.burst = 2'b11;
        1: xfer.size = 3'($urandom_range(7, 6));
        2: begin
          xfer.burst = AXI_WRAP;
          xfer.len = 8'(2 + 2 * $urandom_range(2));
        end
        3: begin
          xfer.burst = AXI_WRAP;
          xfer.size = 3'($urandom_range(5, 1));
          xfer.len = 8'd3;
          xfer.addr = (xfer.addr & ~44'(xfer.bytes() - 1)) + 44'(1 + $urandom_range(xfer.bytes() - 2));
        end
        default: begin
          xfer.burst = AXI_INCR;
          xfer.size = 3'd5;
          xfer.addr = (xfer.addr & ~44'hFFF) + 44'h1000 - 44'(32 * (1 + $urandom_range(3)));
          xfer.len = 8'(4 + $urandom_range(8));
        end
      endcase
    endfunction
  endclass

  // I/O MASTER AGENT
  // Drives the bursts queued in aw_queue and ar_queue with random valid and
  // ready delays, at most max_writes and max_reads in flight, and matches
  // every R and B to its burst by ID in AXI order. Completed bursts go to
  // finished, where tests and the model take them.
  class cl2_io_agent extends cl2_io_master;
    cl2_io_xfer aw_queue[$];
    cl2_io_xfer ar_queue[$];
    cl2_io_xfer aw_now;
    cl2_io_xfer ar_now;
    cl2_io_xfer w_order[$];  // AW sent, W beats pending, in AW order
    cl2_io_xfer writes_open[$];  // AW sent, B pending
    cl2_io_xfer reads_open[$];
    cl2_io_xfer finished[$];
    bit w_valid_now;
    bit w_last_now;

    int valid_gap_pct = 20;
    int r_ready_pct = 80;
    int b_ready_pct = 80;
    int max_reads = 8;
    int max_writes = 8;
    int serials;
    int stat_burst[4];  // by AxBURST
    int stat_narrow;
    int stat_partial;  // writes with a beat whose strobes leave out lanes of its transfer
    int error_answers;  // legal bursts answered with an error after a failed fill
    bit expect_decerr;  // the port is the DECERR responder
    bit coherent;  // the port is I/O coherent and its bursts are checked against the model
    int w_early_pct;  // chance that a burst's W beats may go ahead of its AW
    longint first_ready = -1;
    int reads_on_line[line_t];  // open reads by line, for the model's history
    cl2_io_gen gen = new();  // bursts asked for by reads_to_issue and writes_to_issue

    function new(virtual cl2_axi_if vif, cl2_ref_model model);
      super.new(vif, model);
    endfunction

    virtual function void reset();
      super.reset();
      aw_queue.delete();
      ar_queue.delete();
      aw_now = null;
      ar_now = null;
      w_order.delete();
      writes_open.delete();
      reads_open.delete();
      w_valid_now = 0;
      first_ready = -1;
      reads_on_line.delete();
      model.io_reads_open.delete();
    endfunction

    virtual function bit idle();
      return aw_queue.size() == 0 && ar_queue.size() == 0 && aw_now == null && ar_now == null &&
          w_order.size() == 0 && writes_open.size() == 0 && reads_open.size() == 0 && reads_to_issue == 0 &&
          writes_to_issue == 0;
    endfunction

    function void push(cl2_io_xfer xfer);
      xfer.serial = serials++;
      xfer.queued = cycle;
      xfer.expected_resp = xfer.legal() ? AXI_OKAY : AXI_SLVERR;
      stat_burst[xfer.burst]++;
      if (xfer.size < 5) stat_narrow++;
      if (xfer.write) foreach (xfer.strb[n]) if (xfer.strb[n] != xfer.lanes(n)) begin
        stat_partial++;
        break;
      end
      if (xfer.write) aw_queue.push_back(xfer);
      else ar_queue.push_back(xfer);
    endfunction

    function int open_with_id(cl2_io_xfer list[$], bit [5:0] id);
      int count = 0;
      foreach (list[i]) if (list[i].id == id) count++;
      return count;
    endfunction

    function line_t any_line();
      return line_t'({$urandom(), $urandom()});
    endfunction

    // DRIVE
    virtual function void drive(longint now);
      cycle = now;

      // Bursts asked for by count
      for (; reads_to_issue > 0; reads_to_issue--) push(gen.make(0, any_line(), 6'($urandom_range(7))));
      for (; writes_to_issue > 0; writes_to_issue--) push(gen.make(1, any_line(), 6'(32 + $urandom_range(7))));

      // AW and AR, held until taken
      if (aw_now == null && aw_queue.size() > 0 && writes_open.size() < max_writes &&
          (aw_queue[0].aw_lag < 0 || w_order.size() == 0) && $urandom_range(99) >= valid_gap_pct) begin
        aw_now = aw_queue.pop_front();
        aw_now.offered = cycle;
        if (aw_now.aw_lag >= 0 || $urandom_range(99) < w_early_pct) begin
          aw_now.w_queued = 1;
          aw_now.w_from = cycle;
          w_order.push_back(aw_now);
        end
      end
      vif.awvalid = (aw_now != null) && (aw_now.aw_lag < 0 || cycle >= aw_now.offered + aw_now.aw_lag);
      if (aw_now != null) begin
        vif.awid = aw_now.id;
        vif.awaddr = aw_now.addr;
        vif.awlen = aw_now.len;
        vif.awsize = aw_now.size;
        vif.awburst = aw_now.burst;
        vif.awlock = aw_now.lock;
        vif.awcache = aw_now.cache;
        vif.awprot = aw_now.prot;
      end
      if (ar_now == null && ar_queue.size() > 0 && reads_open.size() < max_reads && $urandom_range(99) >= valid_gap_pct) begin
        ar_now = ar_queue.pop_front();
        ar_now.offered = cycle;
      end
      vif.arvalid = (ar_now != null);
      if (ar_now != null) begin
        vif.arid = ar_now.id;
        vif.araddr = ar_now.addr;
        vif.arlen = ar_now.len;
        vif.arsize = ar_now.size;
        vif.arburst = ar_now.burst;
        vif.arlock = ar_now.lock;
        vif.arcache = ar_now.cache;
        vif.arprot = ar_now.prot;
      end

      // W in AW order, a beat once offered stays until taken
      if (!w_valid_now && w_order.size() > 0 && cycle >= w_order[0].w_from && $urandom_range(99) >= valid_gap_pct) begin
        w_valid_now = 1;
        w_last_now = w_order[0].wlast_random ? 1'($urandom_range(1)) : (w_order[0].beats == w_order[0].len);
      end
      vif.wvalid = w_valid_now;
      if (w_valid_now) begin
        cl2_io_xfer xfer = w_order[0];
        vif.wdata = xfer.data[xfer.beats];
        vif.wstrb = xfer.strb[xfer.beats];
        vif.wlast = w_last_now;
      end

      foreach (reads_on_line[la]) model.io_record(la);

      vif.rready = $urandom_range(99) < r_ready_pct;
      vif.bready = $urandom_range(99) < b_ready_pct;
    endfunction

    // SAMPLE
    virtual function void sample(bit in_reset);
      if (in_reset) begin
        check(!vif.arready && !vif.awready && !vif.wready && !vif.rvalid && !vif.bvalid, "ready or valid high in reset");
        return;
      end
      if (first_ready < 0 && (vif.arready || vif.awready || vif.wready)) first_ready = cycle;
      if (first_ready_cycle < 0) first_ready_cycle = first_ready;

      if (vif.awvalid && vif.awready) begin
        if (!aw_now.w_queued) begin
          aw_now.w_from = cycle + aw_now.w_lag;
          w_order.push_back(aw_now);
        end
        aw_now.w_queued = 1;
        aw_now.addressed = cycle;
        writes_open.push_back(aw_now);
        aw_now = null;
      end
      if (vif.arvalid && vif.arready) begin
        ar_now.addressed = cycle;
        reads_open.push_back(ar_now);
        io_read_address(ar_now);
        ar_now = null;
      end
      if (vif.wvalid && vif.wready) begin
        cl2_io_xfer xfer = w_order[0];
        io_write_beat(xfer, xfer.beats);
        xfer.beats++;
        if (xfer.addressed < 0) xfer.w_before_aw++;
        xfer.w_from = cycle + 1 + xfer.w_gap;
        w_valid_now = 0;
        if (xfer.beats == xfer.count()) void'(w_order.pop_front());
      end

      if (vif.rvalid && vif.rready) take_r();
      if (vif.bvalid && vif.bready) take_b();
      foreach (reads_on_line[la]) model.io_record(la);
    endfunction

    function void take_r();
      cl2_io_xfer xfer = null;
      int index;
      foreach (reads_open[i])
        if (reads_open[i].id == vif.rid) begin
          xfer = reads_open[i];
          index = i;
          break;
        end
      if (xfer == null) begin
        check(0, $sformatf("R with RID %0d and no read open", vif.rid));
        return;
      end
      if (xfer.beats == 0) xfer.first_beat = cycle;
      xfer.data.push_back(vif.rdata);
      xfer.resp.push_back(vif.rresp);
      if (coherent) io_read_beat(xfer, xfer.beats, vif.rdata, vif.rresp);
      xfer.beats++;
      check(vif.rlast == (xfer.beats == xfer.count()),
            $sformatf("RLAST %0d on beat %0d of %s", vif.rlast, xfer.beats, xfer.describe()));
      if (expect_decerr) begin
        check(vif.rresp == AXI_DECERR, $sformatf("RRESP %0d, DECERR expected", vif.rresp));
        check(vif.rdata == 0, "R data not zero from the DECERR responder");
      end
      if (xfer.beats == xfer.count() || vif.rlast) begin
        reads_open.delete(index);
        xfer.finished = cycle;
        finished.push_back(xfer);
        reads_done++;
        io_read_done(xfer);
      end
    endfunction

    function void take_b();
      cl2_io_xfer xfer = null;
      int index;
      foreach (writes_open[i])
        if (writes_open[i].id == vif.bid) begin
          xfer = writes_open[i];
          index = i;
          break;
        end
      if (xfer == null || xfer.beats < xfer.count()) begin
        check(0, $sformatf("B with BID %0d before the last W beat of a write with that ID", vif.bid));
        return;
      end
      if (expect_decerr) begin
        check(vif.bresp == AXI_DECERR, $sformatf("BRESP %0d, DECERR expected", vif.bresp));
        check(index == 0, "DECERR responder answers writes out of AW order");
      end
      if (coherent && xfer.check_resp && vif.bresp inside {AXI_SLVERR, AXI_DECERR} && xfer.legal() && fill_failed(xfer))
        error_answers++;
      else if (coherent && xfer.check_resp)
        check(vif.bresp == xfer.expected_resp, $sformatf("BRESP %0d for %s, %0d expected", vif.bresp, xfer.describe(),
                                                         xfer.expected_resp));
      if (coherent && vif.bresp != AXI_OKAY && xfer.failure_known)
        model.io_write_failed(xfer.burst_no, $sformatf("I/O %s", xfer.describe()));
      else if (coherent) model.io_write_done(xfer.burst_no, vif.bresp == AXI_OKAY, $sformatf("I/O %s", xfer.describe()));
      writes_open.delete(index);
      xfer.resp.push_back(vif.bresp);
      xfer.finished = cycle;
      finished.push_back(xfer);
      writes_done++;
    endfunction

    function void report();
      $display("I/O bursts FIXED %0d INCR %0d WRAP %0d, narrow %0d, partial writes %0d, reads %0d, writes %0d, error answers %0d",
               stat_burst[AXI_FIXED], stat_burst[AXI_INCR], stat_burst[AXI_WRAP], stat_narrow, stat_partial, reads_done,
               writes_done, error_answers);
    endfunction

    // MODEL EVENTS
    function void io_read_address(cl2_io_xfer xfer);
      if (!coherent || !xfer.legal()) return;
      for (int n = 0; n < xfer.count(); n++) begin
        line_t la = line_t'(xfer.beat_addr(n) >> 6);
        if (n > 0 && la == line_t'(xfer.beat_addr(n - 1) >> 6)) continue;
        reads_on_line[la]++;
        model.io_reads_open[la]++;
        model.io_record(la);
        if (!xfer.fill_errors_at.exists(la)) xfer.fill_errors_at[la] = model.line(la).fill_errors;
      end
    endfunction

    // A fill of one of the burst's lines failed since the burst could reach
    // it, or one of its lines holds an uncorrectable word
    function bit fill_failed(cl2_io_xfer xfer, bit any_line = 1, line_t la = 0);
      foreach (xfer.fill_errors_at[l])
        if ((any_line || l == la) && (model.line(l).fill_errors > xfer.fill_errors_at[l] || model.ecc_bad.exists(l)))
          return 1;
      return 0;
    endfunction

    function void io_read_done(cl2_io_xfer xfer);
      if (!coherent || !xfer.legal()) return;
      for (int n = 0; n < xfer.count(); n++) begin
        line_t la = line_t'(xfer.beat_addr(n) >> 6);
        if (n > 0 && la == line_t'(xfer.beat_addr(n - 1) >> 6)) continue;
        if (--model.io_reads_open[la] == 0) model.io_reads_open.delete(la);
        if (--reads_on_line[la] == 0) begin
          reads_on_line.delete(la);
          model.io_versions.delete(la);
        end
      end
    endfunction

    // Each byte of a beat against the values its word held since the AR
    function void io_read_beat(cl2_io_xfer xfer, int n, bit [255:0] data, bit [1:0] resp);
      bit [43:0] at;
      line_t la;
      bit [31:0] lanes;
      at = xfer.beat_addr(n);
      la = line_t'(at >> 6);
      if (xfer.check_resp && resp inside {AXI_SLVERR, AXI_DECERR} && xfer.legal() && fill_failed(xfer, 0, la))
        error_answers++;
      else if (xfer.check_resp)
        check(resp == xfer.expected_resp, $sformatf("RRESP %0d on beat %0d of %s, %0d expected", resp, n, xfer.describe(),
                                                   xfer.expected_resp));
      if (!xfer.legal()) begin
        check(data == 0, $sformatf("R data of refused %s not zero", xfer.describe()));
        return;
      end
      if (resp != AXI_OKAY) return;
      lanes = xfer.lanes(n);
      for (int half_word = 0; half_word < 4; half_word++) begin
        bit [7:0] bytes = lanes[half_word*8+:8];
        if (bytes != 0)
          model.io_read_word(la, int'(at[5]) * 4 + half_word, bytes, data[half_word*64+:64], xfer.addressed,
                             $sformatf("I/O %s beat %0d", xfer.describe(), n));
      end
    endfunction

    // Gathers the strobed bytes of each line and hands a line to the model
    // with the last beat that falls in it
    function void io_write_beat(cl2_io_xfer xfer, int n);
      bit [43:0] at;
      line_t la;
      bit [31:0] taken;
      if (!coherent) return;
      if (n == 0) begin
        xfer.burst_no = model.io_write_begin();
        xfer.run_strobes = 0;
      end
      if (!xfer.legal()) return;
      at = xfer.beat_addr(n);
      la = line_t'(at >> 6);
      taken = xfer.strb[n] & xfer.lanes(n);
      for (int lane = 0; lane < 32; lane++)
        if (taken[lane]) begin
          xfer.run_data[(int'(at[5]) * 32 + lane)*8+:8] = xfer.data[n][lane*8+:8];
          xfer.run_strobes[int'(at[5]) * 32 + lane] = 1;
        end
      if (n == xfer.len || line_t'(xfer.beat_addr(n + 1) >> 6) != la) begin
        if (xfer.run_strobes != 0) begin
          if (!xfer.fill_errors_at.exists(la)) xfer.fill_errors_at[la] = model.line(la).fill_errors;
          model.io_write_line(xfer.burst_no, xfer.id, la, xfer.run_data, xfer.run_strobes);
        end
        xfer.run_strobes = 0;
      end
    endfunction
  endclass

  // I/O READ LOAD
  // One-line reads kept queued, so that ARVALID is high whenever the master
  // has a read, and the agent opens as many as the port accepts. A line is
  // read from half 0 with INCR or from half 1 with WRAP, so every burst is
  // one line operation. ARIDs rotate over the ids given.
  class cl2_io_hit_load extends cl2_side_load;
    cl2_io_agent agent;
    cl2_io_xfer sent[$];
    int queued = 4;  // bursts waiting behind the one on AR
    int most_open;
    longint held;  // cycles with ARVALID high and ARREADY low
    bit watching;

    function new(cl2_io_agent agent);
      this.agent = agent;
    endfunction

    function void saturate();
      agent.max_reads = 1 << 30;
      agent.valid_gap_pct = 0;
      agent.r_ready_pct = 100;
      agent.b_ready_pct = 100;
      if (watching) return;
      watching = 1;
      fork
        watch();
      join_none
    endfunction

    task automatic watch();
      forever begin
        @(negedge agent.vif.clk);
        #4;
        if (agent.vif.arvalid && !agent.vif.arready) held++;
        if (agent.reads_open.size() > most_open) most_open = agent.reads_open.size();
      end
    endtask

    function void read_line(line_t la, int ids);
      cl2_io_xfer xfer = new();
      bit half = $urandom_range(1);
      xfer.id = 6'(sent.size() % ids);
      xfer.addr = {la, half, 5'b0};
      xfer.len = 8'd1;
      xfer.size = 3'd5;
      xfer.burst = half ? AXI_WRAP : AXI_INCR;
      agent.push(xfer);
      sent.push_back(xfer);
    endfunction

    virtual task run(line_t pool[$], longint stop, int ids);
      saturate();
      while (agent.cycle < stop) begin
        while (agent.ar_queue.size() < queued) read_line(pool[$urandom_range(pool.size() - 1)], ids);
        @(negedge agent.vif.clk);
      end
    endtask

    virtual task run_lines(line_t lines[$], longint stop, int ids);
      int next = 0;
      saturate();
      while (agent.cycle < stop && next < lines.size()) begin
        while (agent.ar_queue.size() < queued && next < lines.size()) read_line(lines[next++], ids);
        @(negedge agent.vif.clk);
      end
    endtask

    virtual function void latencies(longint from, longint to, ref int values[$], ref string names[$]);
      values.delete();
      names.delete();
      foreach (sent[i]) begin
        cl2_io_xfer xfer = sent[i];
        if (xfer.offered < 0 || xfer.offered >= to || (xfer.first_beat >= 0 && xfer.first_beat < from)) continue;
        if (xfer.first_beat < 0) begin
          values.push_back(1 << 30);
          names.push_back($sformatf("%s ARVALID at %0d, no R beat", xfer.describe(), xfer.offered));
          continue;
        end
        values.push_back(int'(xfer.first_beat - xfer.offered));
        names.push_back($sformatf("%s ARVALID at %0d, AR taken at %0d, first beat at %0d", xfer.describe(),
                                  xfer.offered, xfer.addressed, xfer.first_beat));
      end
    endfunction

    virtual function int reads_in_flight();
      return agent.reads_open.size();
    endfunction

    virtual function void port_stats(output int most_open, output longint held, output int issued,
                                     output int finished);
      most_open = this.most_open;
      held = this.held;
      issued = sent.size();
      finished = 0;
      foreach (sent[i]) if (sent[i].finished >= 0) finished++;
    endfunction
  endclass

endpackage
