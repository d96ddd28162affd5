module io_decerr_tb;

  localparam int ID_W = 6;
  localparam int ADDR_W = 44;
  localparam int BEAT_W = 256;
  localparam int MAX_SIZE = 5;  // 32-byte beats
  localparam logic [1:0] BURST_FIXED = 2'd0;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [1:0] BURST_WRAP = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  typedef struct packed {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    logic [7:0]        len;
    logic [2:0]        size;
    logic [1:0]        burst;
    logic              lock;
    logic [3:0]        cache;
    logic [2:0]        prot;
  } burst_t;

  typedef struct {
    logic [ID_W-1:0] id;
    int              left;
  } read_t;

  // PLUSARGS
  int max_cycles;
  int writes;
  int reads;
  int issue_pct;
  int valid_pct;
  int b_ready_pct;
  int r_ready_pct;
  int ready_after_valid;
  int w_lead;
  int id_count;
  int max_len;
  int init_min;
  int init_max;
  int resets;
  int reset_gap;
  int stall_limit;

  initial begin
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("writes=%d", writes)) writes = 300;
    if (!$value$plusargs("reads=%d", reads)) reads = 300;
    if (!$value$plusargs("issue=%d", issue_pct)) issue_pct = 30;
    if (!$value$plusargs("valid=%d", valid_pct)) valid_pct = 70;
    if (!$value$plusargs("b_ready=%d", b_ready_pct)) b_ready_pct = 60;
    if (!$value$plusargs("r_ready=%d", r_ready_pct)) r_ready_pct = 60;
    if (!$value$plusargs("ready_after_valid=%d", ready_after_valid)) ready_after_valid = 0;
    if (!$value$plusargs("w_lead=%d", w_lead)) w_lead = 1000;
    if (!$value$plusargs("ids=%d", id_count)) id_count = 64;
    if (!$value$plusargs("max_len=%d", max_len)) max_len = 256;
    if (!$value$plusargs("init_max=%d", init_max)) init_max = 40;
    if (!$value$plusargs("init_min=%d", init_min)) init_min = 2;
    if (init_min > init_max) init_min = init_max;
    if (!$value$plusargs("resets=%d", resets)) resets = 0;
    if (!$value$plusargs("reset_gap=%d", reset_gap)) reset_gap = 3000;
    if (!$value$plusargs("stall=%d", stall_limit)) stall_limit = 2000;
  end

  // CLOCK AND WATCHDOG
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  always #5ns clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) fail($sformatf("watchdog expired after %0d cycles", cycle));
  end

  function automatic void fail(string reason);
    $display("TEST FAILED: cycle %0d: %s", cycle, reason);
    $fatal(1);
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // DUT
  logic              aw_valid_q = 1'b0;
  burst_t            aw_q;
  logic              w_valid_q = 1'b0;
  logic [BEAT_W-1:0] w_data_q;
  logic [BEAT_W/8-1:0] w_strb_q;
  logic              w_last_q;
  logic              ar_valid_q = 1'b0;
  burst_t            ar_q;
  logic              b_ready_q = 1'b0;
  logic              r_ready_q = 1'b0;
  logic              init_done_q = 1'b0;

  // The master and the register block are reset with the responder, so their
  // outputs drop asynchronously with rst_n.
  wire               ctl_init_done = init_done_q && rst_n;
  wire               awvalid = aw_valid_q && rst_n;
  wire               wvalid = w_valid_q && rst_n;
  wire               arvalid = ar_valid_q && rst_n;

  logic              awready;
  logic              wready;
  logic              bvalid;
  logic [ID_W-1:0]   bid;
  logic [1:0]        bresp;
  logic              arready;
  logic              rvalid;
  logic [ID_W-1:0]   rid;
  logic [BEAT_W-1:0] rdata;
  logic [1:0]        rresp;
  logic              rlast;

  cl2_io_decerr u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctl_init_done (ctl_init_done),
      .io_axi_awvalid(awvalid),
      .io_axi_awready(awready),
      .io_axi_awid   (aw_q.id),
      .io_axi_awaddr (aw_q.addr),
      .io_axi_awlen  (aw_q.len),
      .io_axi_awsize (aw_q.size),
      .io_axi_awburst(aw_q.burst),
      .io_axi_awlock (aw_q.lock),
      .io_axi_awcache(aw_q.cache),
      .io_axi_awprot (aw_q.prot),
      .io_axi_wvalid (wvalid),
      .io_axi_wready (wready),
      .io_axi_wdata  (w_data_q),
      .io_axi_wstrb  (w_strb_q),
      .io_axi_wlast  (w_last_q),
      .io_axi_bvalid (bvalid),
      .io_axi_bready (b_ready_q),
      .io_axi_bid    (bid),
      .io_axi_bresp  (bresp),
      .io_axi_arvalid(arvalid),
      .io_axi_arready(arready),
      .io_axi_arid   (ar_q.id),
      .io_axi_araddr (ar_q.addr),
      .io_axi_arlen  (ar_q.len),
      .io_axi_arsize (ar_q.size),
      .io_axi_arburst(ar_q.burst),
      .io_axi_arlock (ar_q.lock),
      .io_axi_arcache(ar_q.cache),
      .io_axi_arprot (ar_q.prot),
      .io_axi_rvalid (rvalid),
      .io_axi_rready (r_ready_q),
      .io_axi_rid    (rid),
      .io_axi_rdata  (rdata),
      .io_axi_rresp  (rresp),
      .io_axi_rlast  (rlast)
  );

  // BURST GENERATOR
  // Bursts are kept legal: WRAP lengths 2 to 16 beats on an aligned start,
  // FIXED up to 16 beats, INCR inside one 4 KB page.
  function automatic burst_t new_burst();
    burst_t burst;
    int     beats;
    int     bytes;
    int     pick;
    logic [ADDR_W-1:0] base;

    burst.id = ID_W'($urandom_range(id_count - 1, 0));
    burst.size = 3'($urandom_range(MAX_SIZE, 0));
    burst.lock = chance(10);
    burst.cache = 4'($urandom);
    burst.prot = 3'($urandom);
    base = {$urandom, $urandom};

    pick = $urandom_range(99, 0);
    if (pick < 20) begin
      burst.burst = BURST_WRAP;
      beats = 2 << $urandom_range(3, 0);
    end else if (pick < 35) begin
      burst.burst = BURST_FIXED;
      beats = $urandom_range(16, 1);
    end else begin
      burst.burst = BURST_INCR;
      pick = $urandom_range(99, 0);
      if (pick < 30) beats = 1;
      else if (pick < 60) beats = $urandom_range(16, 2);
      else if (pick < 75) beats = 256;
      else beats = $urandom_range(256, 1);
      if (beats > (4096 >> burst.size)) burst.size = 3'($clog2(4096 / beats + 1) - 1);
    end
    if (beats > max_len) beats = max_len;
    if (burst.burst == BURST_WRAP && !(beats inside {2, 4, 8, 16})) burst.burst = BURST_INCR;
    burst.len = 8'(beats - 1);

    bytes = beats << burst.size;
    base = base >> burst.size << burst.size;
    if (burst.burst == BURST_INCR) begin
      base[11:0] = 12'($urandom_range((4096 - bytes) >> burst.size, 0) << burst.size);
    end
    burst.addr = base;
    return burst;
  endfunction

  // MASTER AND SCOREBOARD STATE
  burst_t            aw_todo[$];
  int                w_todo[$];
  burst_t            ar_todo[$];
  logic [ID_W-1:0]   aw_ids[$];  // accepted AWs not yet answered, in AW order
  read_t             reads_open[$];
  int                w_beat;
  int                aw_accepted;
  int                w_done;
  int                b_done;
  int                writes_made;
  int                reads_made;
  int                reads_done;
  bit                init_seen;
  int                stall;
  int                resets_done = 0;
  bit                finishing = 1'b0;
  bit                passed = 1'b0;
  int                init_wait;
  bit                released;

  logic              prev_bvalid;
  logic              prev_bready;
  logic [ID_W+1:0]   prev_b;
  logic              prev_rvalid;
  logic              prev_rready;
  logic [ID_W+BEAT_W+2:0] prev_r;

  // COVERAGE COUNTS
  int                total_b = 0;
  int                total_r_beats = 0;
  int                total_reads = 0;
  int                b_stalls = 0;
  int                r_stalls = 0;
  int                first_accesses = 0;
  int                long_writes = 0;
  int                long_reads = 0;
  int                bursts_of_type[3] = '{0, 0, 0};

  function automatic bit work_left();
    return aw_todo.size() != 0 || w_todo.size() != 0 || ar_todo.size() != 0 ||
        aw_ids.size() != 0 || reads_open.size() != 0 || aw_valid_q || w_valid_q || ar_valid_q;
  endfunction

  function automatic void make_write();
    burst_t burst = new_burst();
    aw_todo.push_back(burst);
    w_todo.push_back(int'(burst.len) + 1);
    writes_made++;
  endfunction

  function automatic void make_read();
    burst_t burst = new_burst();
    ar_todo.push_back(burst);
    reads_made++;
  endfunction

  // RESET INJECTION
  // Released on a clock edge, as the synchronized reset is, and asserted at
  // an arbitrary point inside the cycle.
  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int k = 0; k < resets; k++) begin
      repeat ($urandom_range(reset_gap, reset_gap / 4)) @(posedge clk);
      #($urandom_range(9, 1) * 1ns);
      rst_n = 1'b0;
      #0.5ns;
      if ({awready, wready, arready, bvalid, rvalid} !== '0)
        fail($sformatf("outputs not low right after reset was asserted: awready %b wready %b arready %b bvalid %b rvalid %b",
                       awready, wready, arready, bvalid, rvalid));
      repeat ($urandom_range(4, 1)) @(posedge clk);
      resets_done++;
      rst_n <= 1'b1;
    end
  end

  // MASTER, CHECKS AND MODEL
  always @(posedge clk) begin
    bit aw_hs;
    bit w_hs;
    bit ar_hs;
    bit b_hs;
    bit r_hs;
    int index;

    if (!rst_n) begin
      // The first edges come before any flop has been reset
      if (cycle >= 2 && {awready, wready, arready, bvalid, rvalid} !== '0)
        fail($sformatf("outputs not low in reset: awready %b wready %b arready %b bvalid %b rvalid %b",
                       awready, wready, arready, bvalid, rvalid));

      // Drop everything in flight
      aw_todo.delete();
      w_todo.delete();
      ar_todo.delete();
      aw_ids.delete();
      reads_open.delete();
      w_beat = 0;
      aw_accepted = 0;
      w_done = 0;
      b_done = 0;
      writes_made = 0;
      reads_made = 0;
      reads_done = 0;
      init_seen = 1'b0;
      stall = 0;
      prev_bvalid = 1'b0;
      prev_rvalid = 1'b0;
      init_done_q <= 1'b0;
      b_ready_q <= 1'b0;
      r_ready_q <= 1'b0;

      // Access in cycle R
      // The valids are loaded now and held back by rst_n, so they show in
      // the first cycle after release.
      aw_valid_q <= 1'b0;
      w_valid_q <= 1'b0;
      ar_valid_q <= 1'b0;
      if ((resets_done == 0 || chance(75)) && writes > 0) begin
        make_write();
        aw_q <= aw_todo[0];
        aw_valid_q <= 1'b1;
      end
      if ((resets_done == 0 || chance(75)) && reads > 0) begin
        make_read();
        ar_q <= ar_todo[0];
        ar_valid_q <= 1'b1;
      end
      released = 1'b1;
      init_wait = $urandom_range(init_max, init_min);
    end else begin
      if ($isunknown({awready, wready, arready, bvalid, rvalid}))
        fail("handshake output unknown out of reset");

      if (released && (awvalid || arvalid)) first_accesses++;
      released = 1'b0;

      // Closed until init done
      init_seen = init_seen || ctl_init_done;
      if (!init_seen && (awready || wready || arready))
        fail($sformatf("ready before ctl_init_done: awready %b wready %b arready %b",
                       awready, wready, arready));
      if (init_wait == 0) init_done_q <= 1'b1;
      else init_wait--;

      aw_hs = awvalid && awready;
      w_hs  = wvalid && wready;
      ar_hs = arvalid && arready;
      b_hs  = bvalid && b_ready_q;
      r_hs  = rvalid && r_ready_q;

      // Responses held until taken
      if (prev_bvalid && !prev_bready && (!bvalid || {bid, bresp} != prev_b))
        fail($sformatf("B dropped or changed before BREADY: was id %0d resp %0d, now valid %b id %0d resp %0d",
                       prev_b[ID_W+1:2], prev_b[1:0], bvalid, bid, bresp));
      if (prev_rvalid && !prev_rready && (!rvalid || {rid, rresp, rlast, rdata} != prev_r))
        fail($sformatf("R dropped or changed before RREADY: now valid %b id %0d", rvalid, rid));
      prev_bvalid = bvalid;
      prev_bready = b_ready_q;
      prev_b = {bid, bresp};
      prev_rvalid = rvalid;
      prev_rready = r_ready_q;
      prev_r = {rid, rresp, rlast, rdata};
      if (bvalid && !b_ready_q) b_stalls++;
      if (rvalid && !r_ready_q) r_stalls++;

      // Write response
      if (bvalid) begin
        if (aw_ids.size() == 0 || w_done <= b_done)
          fail($sformatf("B id %0d with no write that has both its AW and its last W beat (AWs %0d, W bursts %0d, Bs %0d)",
                         bid, aw_accepted, w_done, b_done));
        if (bid != aw_ids[0] || bresp != RESP_DECERR)
          fail($sformatf("B id %0d resp %0d, expected id %0d resp DECERR for write %0d",
                         bid, bresp, aw_ids[0], b_done));
      end
      if (b_hs) begin
        void'(aw_ids.pop_front());
        b_done++;
        total_b++;
      end

      // Read data
      if (rvalid) begin
        index = -1;
        foreach (reads_open[i]) begin
          if (index < 0 && reads_open[i].id == rid) index = i;
        end
        if (index < 0) fail($sformatf("R beat with id %0d and no read open on that id", rid));
        if (rresp != RESP_DECERR || rdata != '0)
          fail($sformatf("R beat id %0d resp %0d data nonzero %b, expected DECERR and zero data",
                         rid, rresp, rdata != '0));
        if (rlast != (reads_open[index].left == 1))
          fail($sformatf("R beat id %0d rlast %b with %0d beats left", rid, rlast,
                         reads_open[index].left));
        if (r_hs) begin
          total_r_beats++;
          reads_open[index].left--;
          if (reads_open[index].left == 0) begin
            reads_open.delete(index);
            reads_done++;
            total_reads++;
          end
        end
      end

      // Address and data handshakes
      if (aw_hs) begin
        aw_ids.push_back(aw_q.id);
        aw_accepted++;
        bursts_of_type[aw_q.burst]++;
        if (aw_q.len == 8'd255) long_writes++;
        void'(aw_todo.pop_front());
      end
      if (w_hs) begin
        if (w_last_q) begin
          void'(w_todo.pop_front());
          w_beat = 0;
          w_done++;
        end else begin
          w_beat++;
        end
      end
      if (ar_hs) begin
        reads_open.push_back('{id: ar_q.id, left: int'(ar_q.len) + 1});
        bursts_of_type[ar_q.burst]++;
        if (ar_q.len == 8'd255) long_reads++;
        void'(ar_todo.pop_front());
      end

      // Progress watchdog
      if (init_seen && work_left() && !(aw_hs || w_hs || ar_hs || b_hs || r_hs)) stall++;
      else stall = 0;
      if (stall > stall_limit)
        fail($sformatf("no handshake for %0d cycles, %0d AWs and %0d ARs waiting, %0d writes and %0d reads open",
                       stall, aw_todo.size(), ar_todo.size(), aw_ids.size(), reads_open.size()));

      // New bursts
      if (!finishing && writes_made < writes && chance(issue_pct)) make_write();
      if (!finishing && reads_made < reads && chance(issue_pct)) make_read();

      // Drive AW
      if (!aw_valid_q || aw_hs) begin
        if (aw_todo.size() != 0 && chance(valid_pct)) begin
          aw_q <= aw_todo[0];
          aw_valid_q <= 1'b1;
        end else begin
          aw_valid_q <= 1'b0;
          aw_q <= new_burst();
        end
      end

      // Drive W
      // With a small w_lead the master holds W until its AW is accepted.
      if (!w_valid_q || w_hs) begin
        if (w_todo.size() != 0 && w_done < aw_accepted + w_lead && chance(valid_pct)) begin
          w_valid_q <= 1'b1;
          w_data_q <= {8{$urandom}};
          w_strb_q <= $urandom;
          w_last_q <= (w_beat == w_todo[0] - 1);
        end else begin
          w_valid_q <= 1'b0;
          w_data_q <= {8{$urandom}};
          w_last_q <= 1'($urandom);
        end
      end

      // Drive AR
      if (!ar_valid_q || ar_hs) begin
        if (ar_todo.size() != 0 && chance(valid_pct)) begin
          ar_q <= ar_todo[0];
          ar_valid_q <= 1'b1;
        end else begin
          ar_valid_q <= 1'b0;
          ar_q <= new_burst();
        end
      end

      // Response back-pressure
      if (ready_after_valid != 0) begin
        b_ready_q <= bvalid && !b_hs && chance(b_ready_pct);
        r_ready_q <= rvalid && !r_hs && chance(r_ready_pct);
      end else begin
        b_ready_q <= chance(b_ready_pct);
        r_ready_q <= chance(r_ready_pct);
      end

      // End of test
      if (resets_done == resets && writes_made == writes && reads_made == reads && !work_left() &&
          !finishing) begin
        finishing = 1'b1;
        finish_test();
      end
    end
  end

  task automatic finish_test();
    fork
      begin
        // Quiet period, so a late or extra response is still caught
        repeat (100) @(posedge clk);
        if (b_ready_pct < 100 && writes > 0 && b_stalls == 0) fail("BREADY back-pressure never hit a B");
        if (r_ready_pct < 100 && reads > 0 && r_stalls == 0) fail("RREADY back-pressure never hit an R beat");
        if (writes + reads > 0 && first_accesses == 0) fail("no access in the first cycle after a reset");
        if (max_len == 256 && writes >= 100 && long_writes == 0) fail("no 256-beat write");
        if (max_len == 256 && reads >= 100 && long_reads == 0) fail("no 256-beat read");
        $display("writes answered %0d, reads answered %0d (%0d beats), resets %0d", total_b,
                 total_reads, total_r_beats, resets_done);
        $display("FIXED %0d INCR %0d WRAP %0d, 256-beat writes %0d reads %0d, B stalls %0d, R stalls %0d, cycle-R accesses %0d",
                 bursts_of_type[0], bursts_of_type[1], bursts_of_type[2], long_writes, long_reads,
                 b_stalls, r_stalls, first_accesses);
        passed = 1'b1;
        $finish;
      end
    join_none
  endtask

  // Printed after the simulator's $finish message, so that it is the last
  // line of the log
  final if (passed) $display("TEST PASSED");

endmodule
