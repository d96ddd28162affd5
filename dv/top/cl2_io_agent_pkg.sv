package cl2_io_agent_pkg;

  import cl2_ref_pkg::*;
  import cl2_env_pkg::*;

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
    longint addressed = -1;
    longint finished = -1;
    int serial;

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

    function string describe();
      return $sformatf("%s id %0d addr %h len %0d size %0d burst %0d%s", write ? "write" : "read", id, addr, len, size,
                       burst, lock ? " exclusive" : "");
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

    function bit [43:0] line_addr(line_t la);
      return {la, 6'b0};
    endfunction

    function void fill_write(cl2_io_xfer xfer);
      xfer.data.delete();
      xfer.strb.delete();
      for (int n = 0; n < xfer.count(); n++) begin
        bit [31:0] mask = xfer.lanes(n);
        if ($urandom_range(99) < partial_pct) mask &= $urandom();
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
      if (write) fill_write(xfer);
      return xfer;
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

    int valid_gap_pct = 20;
    int r_ready_pct = 80;
    int b_ready_pct = 80;
    int max_reads = 8;
    int max_writes = 8;
    int serials;
    int stat_burst[4];  // by AxBURST
    int stat_narrow;
    int stat_partial;  // writes with a beat whose strobes leave out lanes of its transfer
    bit expect_decerr;  // the port is the DECERR responder
    longint first_ready = -1;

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
    endfunction

    virtual function bit idle();
      return aw_queue.size() == 0 && ar_queue.size() == 0 && aw_now == null && ar_now == null &&
          w_order.size() == 0 && writes_open.size() == 0 && reads_open.size() == 0;
    endfunction

    function void push(cl2_io_xfer xfer);
      xfer.serial = serials++;
      xfer.queued = cycle;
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

    // DRIVE
    virtual function void drive(longint now);
      cycle = now;

      // AW and AR, held until taken
      if (aw_now == null && aw_queue.size() > 0 && writes_open.size() < max_writes && $urandom_range(99) >= valid_gap_pct)
        aw_now = aw_queue.pop_front();
      vif.awvalid = (aw_now != null);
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
      if (ar_now == null && ar_queue.size() > 0 && reads_open.size() < max_reads && $urandom_range(99) >= valid_gap_pct)
        ar_now = ar_queue.pop_front();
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
      if (!w_valid_now && w_order.size() > 0 && $urandom_range(99) >= valid_gap_pct) w_valid_now = 1;
      vif.wvalid = w_valid_now;
      if (w_valid_now) begin
        cl2_io_xfer xfer = w_order[0];
        vif.wdata = xfer.data[xfer.beats];
        vif.wstrb = xfer.strb[xfer.beats];
        vif.wlast = (xfer.beats == xfer.len);
      end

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

      if (vif.awvalid && vif.awready) begin
        aw_now.addressed = cycle;
        w_order.push_back(aw_now);
        writes_open.push_back(aw_now);
        io_write_address(aw_now);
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
        xfer.beats++;
        w_valid_now = 0;
        if (xfer.beats == xfer.count()) begin
          void'(w_order.pop_front());
          io_write_data(xfer);
        end
      end

      if (vif.rvalid && vif.rready) take_r();
      if (vif.bvalid && vif.bready) take_b();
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
      xfer.data.push_back(vif.rdata);
      xfer.resp.push_back(vif.rresp);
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
      writes_open.delete(index);
      xfer.resp.push_back(vif.bresp);
      xfer.finished = cycle;
      finished.push_back(xfer);
      writes_done++;
      io_write_done(xfer);
    endfunction

    function void report();
      $display("I/O bursts FIXED %0d INCR %0d WRAP %0d, narrow %0d, partial writes %0d, reads %0d, writes %0d",
               stat_burst[AXI_FIXED], stat_burst[AXI_INCR], stat_burst[AXI_WRAP], stat_narrow, stat_partial, reads_done,
               writes_done);
    endfunction

    // MODEL EVENTS
    virtual function void io_write_address(cl2_io_xfer xfer);
    endfunction

    virtual function void io_write_data(cl2_io_xfer xfer);
    endfunction

    virtual function void io_write_done(cl2_io_xfer xfer);
    endfunction

    virtual function void io_read_address(cl2_io_xfer xfer);
    endfunction

    virtual function void io_read_done(cl2_io_xfer xfer);
    endfunction
  endclass

endpackage
