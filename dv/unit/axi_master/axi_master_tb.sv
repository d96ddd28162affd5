// Testbench for cl2_axi_master with bank drivers and an AXI memory model.
module axi_master_tb;

  parameter int NBANK = 2;
  parameter int BANK_BASE = 2;

  localparam int LA_W = 38;
  localparam int BEAT_W = 256;
  localparam int MSHRS = 32;
  localparam int MAX_REPORTS = 10;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;

  // PLUSARGS
  string test_name;
  int    max_cycles;
  int    read_target;
  int    write_target;
  int    pool_size;
  int    ar_ready_pct;
  int    aw_ready_pct;
  int    w_ready_pct;
  int    r_send_pct;
  int    r_error_pct;
  int    b_error_pct;
  int    latency_max;
  int    gap_max;
  int    issue_pct;
  int    write_pct;
  int    interleave_pct;
  int    w_valid_pct;
  int    min_w_rate;
  int    fence_target;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("reads=%d", read_target)) read_target = 1500;
    if (!$value$plusargs("writes=%d", write_target)) write_target = 800;
    if (!$value$plusargs("pool=%d", pool_size)) pool_size = 12;
    if (!$value$plusargs("ar_ready=%d", ar_ready_pct)) ar_ready_pct = 70;
    if (!$value$plusargs("aw_ready=%d", aw_ready_pct)) aw_ready_pct = 70;
    if (!$value$plusargs("w_ready=%d", w_ready_pct)) w_ready_pct = 70;
    if (!$value$plusargs("r_send=%d", r_send_pct)) r_send_pct = 80;
    if (!$value$plusargs("r_error=%d", r_error_pct)) r_error_pct = 5;
    if (!$value$plusargs("b_error=%d", b_error_pct)) b_error_pct = 10;
    if (!$value$plusargs("latency=%d", latency_max)) latency_max = 120;
    if (!$value$plusargs("gap=%d", gap_max)) gap_max = 4;
    if (!$value$plusargs("issue=%d", issue_pct)) issue_pct = 40;
    if (!$value$plusargs("write=%d", write_pct)) write_pct = 25;
    if (!$value$plusargs("interleave=%d", interleave_pct)) interleave_pct = 30;
    if (!$value$plusargs("w_valid=%d", w_valid_pct)) w_valid_pct = 70;
    if (!$value$plusargs("min_w_rate=%d", min_w_rate)) min_w_rate = 0;
    if (!$value$plusargs("fences=%d", fence_target)) fence_target = 0;
  end

  // CLOCK, RESET AND WATCHDOG
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint now = 0;

  always #5ns clk = ~clk;

  int errors = 0;
  bit passed = 1'b0;

  function automatic void fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1);
  endfunction

  function automatic void mismatch(string what);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: %s", now, what);
  endfunction

  // DUT
  logic [       NBANK-1:0] bank_ar_valid;
  logic [  NBANK*LA_W-1:0] bank_ar_line;
  logic [       NBANK-1:0] bank_ar_half;
  logic [     NBANK*5-1:0] bank_ar_mshr;
  logic [       NBANK-1:0] axm_ar_ready;
  logic [       NBANK-1:0] axm_r_valid;
  logic [     NBANK*5-1:0] axm_r_mshr;
  logic [       NBANK-1:0] axm_r_half;
  logic [       NBANK-1:0] axm_r_last;
  logic [       NBANK-1:0] axm_r_err;
  logic [       NBANK-1:0] axm_r_dec;
  logic [NBANK*BEAT_W-1:0] axm_r_data;
  logic [       NBANK-1:0] bank_aw_valid;
  logic [  NBANK*LA_W-1:0] bank_aw_line;
  logic [       NBANK-1:0] axm_aw_ready;
  logic [       NBANK-1:0] bank_w_valid;
  logic [NBANK*BEAT_W-1:0] bank_w_data;
  logic [       NBANK-1:0] bank_w_last;
  logic [       NBANK-1:0] axm_w_ready;
  logic                    axm_err_valid;
  logic [        LA_W-1:0] axm_err_line;
  logic [             1:0] axm_err_bank;
  logic [       NBANK-1:0] fence_open;
  logic [       NBANK-1:0] fence_close;
  logic [        LA_W-1:0] fence_line;
  logic [        LA_W-1:0] fence_mask;
  logic [       NBANK-1:0] fence_done;
  logic [       NBANK-1:0] fence_err;

  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic arvalid, arready, rvalid, rready, rlast;
  logic [5:0] awid, bid, arid, rid;
  logic [43:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic [3:0] awcache, arcache;
  logic [BEAT_W-1:0] wdata, rdata;
  logic [BEAT_W/8-1:0] wstrb;

  cl2_axi_master #(
      .NBANK    (NBANK),
      .BANK_BASE(BANK_BASE)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .bank_ar_valid  (bank_ar_valid),
      .bank_ar_line   (bank_ar_line),
      .bank_ar_half   (bank_ar_half),
      .bank_ar_mshr   (bank_ar_mshr),
      .axm_ar_ready   (axm_ar_ready),
      .axm_r_valid    (axm_r_valid),
      .axm_r_mshr     (axm_r_mshr),
      .axm_r_half     (axm_r_half),
      .axm_r_last     (axm_r_last),
      .axm_r_err      (axm_r_err),
      .axm_r_dec      (axm_r_dec),
      .axm_r_data     (axm_r_data),
      .bank_aw_valid  (bank_aw_valid),
      .bank_aw_line   (bank_aw_line),
      .axm_aw_ready   (axm_aw_ready),
      .bank_w_valid   (bank_w_valid),
      .bank_w_data    (bank_w_data),
      .bank_w_last    (bank_w_last),
      .axm_w_ready    (axm_w_ready),
      .axm_err_valid  (axm_err_valid),
      .axm_err_line   (axm_err_line),
      .axm_err_bank   (axm_err_bank),
      .mnt_fence_open (fence_open),
      .mnt_fence_close(fence_close),
      .mnt_fence_line (fence_line),
      .mnt_fence_mask (fence_mask),
      .axm_fence_done (fence_done),
      .axm_fence_err  (fence_err),
      .m_axi_awvalid  (awvalid),
      .m_axi_awready  (awready),
      .m_axi_awid     (awid),
      .m_axi_awaddr   (awaddr),
      .m_axi_awlen    (awlen),
      .m_axi_awsize   (awsize),
      .m_axi_awburst  (awburst),
      .m_axi_awcache  (awcache),
      .m_axi_awprot   (awprot),
      .m_axi_wvalid   (wvalid),
      .m_axi_wready   (wready),
      .m_axi_wdata    (wdata),
      .m_axi_wstrb    (wstrb),
      .m_axi_wlast    (wlast),
      .m_axi_bvalid   (bvalid),
      .m_axi_bready   (bready),
      .m_axi_bid      (bid),
      .m_axi_bresp    (bresp),
      .m_axi_arvalid  (arvalid),
      .m_axi_arready  (arready),
      .m_axi_arid     (arid),
      .m_axi_araddr   (araddr),
      .m_axi_arlen    (arlen),
      .m_axi_arsize   (arsize),
      .m_axi_arburst  (arburst),
      .m_axi_arcache  (arcache),
      .m_axi_arprot   (arprot),
      .m_axi_rvalid   (rvalid),
      .m_axi_rready   (rready),
      .m_axi_rid      (rid),
      .m_axi_rdata    (rdata),
      .m_axi_rresp    (rresp),
      .m_axi_rlast    (rlast)
  );

  // BEAT PATTERN
  // Every beat names its line, half, write tag and response, so the bank
  // side can check routing, order, data and error without knowing IDs.
  function automatic logic [BEAT_W-1:0] pattern(logic [LA_W-1:0] line, bit half, int unsigned tag,
                                                logic [1:0] resp);
    logic [BEAT_W-1:0] beat;
    beat = '0;
    beat[37:0] = line;
    beat[38] = half;
    beat[70:39] = tag;
    beat[72:71] = resp;
    for (int chunk = 0; chunk < 5; chunk++) begin
      beat[73+chunk*32+:32] = line[31:0] ^ (tag * 32'h9E37_79B9) ^ {31'd0, half} ^ chunk;
    end
    return beat;
  endfunction

  function automatic int bank_of(logic [LA_W-1:0] line);
    return (NBANK > 1) ? int'(line[0]) : 0;
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // SHARED MODEL STATE
  int unsigned line_tag[logic [LA_W-1:0]];  // last write taken from a bank, per line
  int unsigned memory_tag[logic [LA_W-1:0]];  // last write applied at a B, per line
  int unsigned write_tag_next = 1;
  int in_flight_writes[logic [LA_W-1:0]];  // bank AW handshake to memory B
  logic [LA_W-1:0] line_pool[NBANK][$];
  int reads_done = 0;
  int w_beats = 0;
  longint first_w_cycle = -1;
  longint last_w_cycle = 0;
  int reads_completed[NBANK];
  int writes_completed[NBANK];
  int writes_done = 0;
  int hazard_reads = 0;
  int hazard_writes = 0;
  int read_errors = 0;
  int write_errors = 0;

  // Every write taken from a bank, by write tag, for the fence checks
  typedef struct {
    logic [LA_W-1:0] line;
    int              bank;
    longint          aw_cycle;  // bank AW handshake
    longint          b_cycle;   // B on the port, -1 before it
    logic [1:0]      resp;
  } write_log_t;
  write_log_t write_log[int unsigned];

  // DIRECTED CONTROLS
  bit stop_issue = 1'b0;
  bit directed = 1'b0;
  bit force_ar[NBANK];
  logic [LA_W-1:0] force_ar_line[NBANK];
  bit force_aw[NBANK];
  logic [LA_W-1:0] force_aw_line[NBANK];
  bit hold_b = 1'b0;
  logic [LA_W-1:0] hold_b_line;
  longint port_ar_cycle[logic [LA_W-1:0]];
  logic [5:0] port_ar_ids[logic [LA_W-1:0]][$];  // ARIDs in issue order
  longint port_aw_cycle[logic [LA_W-1:0]];
  longint b_cycle[logic [LA_W-1:0]];
  int port_ar_count[NBANK];

  // MEMORY MODEL
  typedef struct {
    logic [5:0]      id;
    logic [LA_W-1:0] line;
    bit              half;
    int unsigned     tag;
    longint          ready;
    int              beat;
  } read_job_t;

  typedef struct {
    logic [5:0]      id;
    logic [LA_W-1:0] line;
    int unsigned     tag;
    longint          ready;
  } write_job_t;

  typedef struct {
    logic [5:0]      id;
    logic [LA_W-1:0] line;
  } aw_t;

  typedef struct {
    logic [BEAT_W-1:0] data;
    logic              last;
  } w_beat_t;

  read_job_t read_jobs[$];
  write_job_t write_jobs[$];
  aw_t aw_queue[$];
  w_beat_t w_queue[$];
  bit read_open[64];
  bit write_open[64];
  int port_writes[logic [LA_W-1:0]];  // AW at the port to B

  typedef struct {
    logic [LA_W-1:0] line;
    logic [1:0]      bank;
    longint          cycle;
  } err_t;
  err_t              err_expect  [$];

  logic              r_sent_q;
  logic [BEAT_W-1:0] r_sent_data;
  int                r_sent_bank;

  always @(posedge clk) memory_step();

  task automatic memory_step();
    int aw_earlier;
    if (!rst_n) begin
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
    end else begin
      // AR
      if (arvalid && arready) begin
        read_job_t job;
        logic [LA_W-1:0] line = araddr[43:6];
        if (read_open[arid]) mismatch($sformatf("ARID %0d reused while outstanding", arid));
        if (port_writes.exists(line) && port_writes[line] > 0)
          mismatch($sformatf("AR for line %h while its write awaits B", line));
        if (araddr[4:0] != 0 || arlen != 1 || arsize != 5 || arburst != 2'b10)
          mismatch("AR is not a two-beat WRAP burst");
        if (arcache != 4'b0011 || arprot != 3'b000) mismatch("AR cache or prot attributes");
        read_open[arid] = 1'b1;
        job.id = arid;
        job.line = line;
        job.half = araddr[5];
        job.tag = memory_tag.exists(line) ? memory_tag[line] : 0;
        job.ready = now + $urandom_range(latency_max, 2);
        job.beat = 0;
        read_jobs.push_back(job);
        port_ar_cycle[line] = now;
        port_ar_ids[line].push_back(arid);
        port_ar_count[bank_of(line)]++;
      end
      arready <= chance(ar_ready_pct);

      // AW AND W
      aw_earlier = aw_queue.size();
      if (awvalid && awready) begin
        aw_t aw;
        aw.id   = awid;
        aw.line = awaddr[43:6];
        if (write_open[awid]) mismatch($sformatf("AWID %0d reused while outstanding", awid));
        if (port_writes.exists(aw.line) && port_writes[aw.line] > 0)
          mismatch($sformatf("AW for line %h while an earlier write awaits B", aw.line));
        if (awaddr[5:0] != 0 || awlen != 1 || awsize != 5 || awburst != 2'b01)
          mismatch("AW is not a two-beat INCR line burst");
        if (awcache != 4'b0011 || awprot != 3'b000) mismatch("AW cache or prot attributes");
        write_open[awid] = 1'b1;
        port_writes[aw.line] = port_writes.exists(aw.line) ? port_writes[aw.line] + 1 : 1;
        port_aw_cycle[aw.line] = now;
        aw_queue.push_back(aw);
      end
      if (wvalid && wready) begin
        w_beat_t beat;
        w_beats++;
        if (first_w_cycle < 0) first_w_cycle = now;
        last_w_cycle = now;
        if (aw_earlier * 2 <= w_queue.size())
          mismatch("W beat before the AW of its burst was accepted");
        beat.data = wdata;
        beat.last = wlast;
        if (wstrb != '1) mismatch("WSTRB not all ones");
        w_queue.push_back(beat);
      end
      awready <= chance(aw_ready_pct);
      wready  <= chance(w_ready_pct);

      while (aw_queue.size() > 0 && w_queue.size() >= 2) begin
        aw_t aw = aw_queue.pop_front();
        w_beat_t first = w_queue.pop_front();
        w_beat_t second = w_queue.pop_front();
        write_job_t job;
        int unsigned tag = first.data[70:39];
        if (first.last || !second.last) mismatch("WLAST not on the second beat");
        if (first.data != pattern(aw.line, 1'b0, tag, OKAY))
          mismatch($sformatf("W beat 0 for line %h carries wrong data", aw.line));
        if (second.data != pattern(aw.line, 1'b1, tag, OKAY))
          mismatch($sformatf("W beat 1 for line %h carries wrong data", aw.line));
        job.id = aw.id;
        job.line = aw.line;
        job.tag = tag;
        job.ready = now + $urandom_range(latency_max, 2);
        write_jobs.push_back(job);
      end

      // R
      rvalid <= 1'b0;
      begin
        int ready_jobs[$];
        int busy_job = -1;
        foreach (read_jobs[index]) begin
          if (read_jobs[index].ready <= now) ready_jobs.push_back(index);
          if (read_jobs[index].beat == 1) busy_job = index;
        end
        if (ready_jobs.size() > 0 && chance(r_send_pct)) begin
          int pick = ready_jobs[$urandom_range(ready_jobs.size()-1, 0)];
          logic [1:0] resp = OKAY;
          bit half;
          if (busy_job >= 0 && !chance(interleave_pct) && read_jobs[busy_job].ready <= now)
            pick = busy_job;
          if (chance(r_error_pct)) resp = chance(50) ? SLVERR : DECERR;
          half = read_jobs[pick].half ^ (read_jobs[pick].beat == 1);
          rvalid <= 1'b1;
          rid <= read_jobs[pick].id;
          rresp <= resp;
          rlast <= (read_jobs[pick].beat == 1);
          rdata <= pattern(read_jobs[pick].line, half, read_jobs[pick].tag, resp);
          if (read_jobs[pick].beat == 1) begin
            read_open[read_jobs[pick].id] = 1'b0;
            read_jobs.delete(pick);
          end else begin
            read_jobs[pick].beat  = 1;
            read_jobs[pick].ready = now + 1 + $urandom_range(gap_max, 0);
          end
        end
      end

      // B
      bvalid <= 1'b0;
      begin
        int ready_jobs[$];
        foreach (write_jobs[index]) begin
          if (write_jobs[index].ready <= now && !(hold_b && write_jobs[index].line == hold_b_line))
            ready_jobs.push_back(index);
        end
        if (ready_jobs.size() > 0 && chance(r_send_pct)) begin
          int pick = ready_jobs[$urandom_range(ready_jobs.size()-1, 0)];
          write_job_t job = write_jobs[pick];
          logic [1:0] resp = OKAY;
          if (chance(b_error_pct)) resp = chance(50) ? SLVERR : DECERR;
          bvalid <= 1'b1;
          bid <= job.id;
          bresp <= resp;
          // The model writes the line whatever the response.
          memory_tag[job.line] = job.tag;
          if (write_log.exists(job.tag)) begin
            write_log[job.tag].b_cycle = now + 1;
            write_log[job.tag].resp = resp;
          end
          write_open[job.id] = 1'b0;
          port_writes[job.line]--;
          in_flight_writes[job.line]--;
          if (!b_cycle.exists(job.line)) b_cycle[job.line] = now + 1;
          writes_done++;
          writes_completed[bank_of(job.line)]++;
          if (resp != OKAY) begin
            err_t expect_err;
            expect_err.line  = job.line;
            expect_err.bank  = 2'(BANK_BASE + bank_of(job.line));
            expect_err.cycle = now + 3;
            err_expect.push_back(expect_err);
            write_errors++;
          end
          write_jobs.delete(pick);
        end
      end
    end
  endtask

  // R TIMING AND ROUTING
  // A beat on the port in cycle t must reach exactly its bank in t+1 with
  // the same data.
  always @(posedge clk) r_check_step();

  int reset_cycles = 0;

  task automatic r_check_step();
    if (!rst_n) begin
      r_sent_q <= 1'b0;
      reset_cycles++;
      // The first edge in reset applies the asynchronous reset in simulation.
      if (reset_cycles > 1 && ({arvalid, awvalid, wvalid, rready, bready, axm_err_valid} !== '0
          || {axm_ar_ready, axm_aw_ready, axm_w_ready, axm_r_valid} !== '0))
        mismatch($sformatf(
                 "valid or ready output high in reset: %b %b",
                 {
                   arvalid, awvalid, wvalid, rready, bready, axm_err_valid
                 },
                 {
                   axm_ar_ready, axm_aw_ready, axm_w_ready, axm_r_valid
                 }
                 ));
    end else begin
      reset_cycles = 0;
      if (r_sent_q) begin
        logic [NBANK-1:0] expect_valid = '0;
        expect_valid[r_sent_bank] = 1'b1;
        if (axm_r_valid !== expect_valid)
          mismatch(
              $sformatf(
              "axm_r_valid %b, expected %b one cycle after the R beat", axm_r_valid, expect_valid));
        else if (axm_r_data[r_sent_bank*BEAT_W+:BEAT_W] !== r_sent_data)
          mismatch("axm_r_data differs from the R beat");
      end else if (axm_r_valid !== '0) begin
        mismatch("axm_r_valid without an R beat in the cycle before");
      end
      r_sent_q <= rvalid;
      r_sent_data <= rdata;
      r_sent_bank <= bank_of(rdata[37:0]);
      if (rready !== 1'b1 || bready !== 1'b1) mismatch("RREADY or BREADY low out of reset");
    end
  endtask

  // WRITE ERROR REPORTS
  always @(posedge clk) err_check_step();

  task automatic err_check_step();
    if (rst_n && axm_err_valid) begin
      if (err_expect.size() == 0) begin
        mismatch($sformatf("axm_err_valid for line %h without an error B", axm_err_line));
      end else begin
        err_t expect_err = err_expect.pop_front();
        if (axm_err_line !== expect_err.line || axm_err_bank !== expect_err.bank
            || now != expect_err.cycle)
          mismatch($sformatf(
                   "axm_err line %h bank %0d cycle %0d, expected line %h bank %0d cycle %0d",
                   axm_err_line,
                   axm_err_bank,
                   now,
                   expect_err.line,
                   expect_err.bank,
                   expect_err.cycle
                   ));
      end
    end
  endtask

  // BANK DRIVERS
  typedef struct {
    bit              busy;
    logic [LA_W-1:0] line;
    bit              half;
    int unsigned     tag;
    int              beats;
    bit              issued;
  } mshr_t;

  typedef struct {
    logic [LA_W-1:0] line;
    int unsigned     tag;
  } write_t;

  mshr_t  mshr           [NBANK]              [MSHRS];
  write_t bank_writes    [NBANK]              [    $];
  int     reads_open_line[logic   [LA_W-1:0]];
  int     reads_issued   [NBANK];
  int     writes_issued  [NBANK];
  int     w_beat         [NBANK];
  logic   ar_valid_q     [NBANK];
  logic   aw_valid_q     [NBANK];
  logic   w_valid_q      [NBANK];
  longint ar_take_cycle  [logic   [LA_W-1:0]];
  longint ar_valid_cycle [NBANK];

  for (genvar bank = 0; bank < NBANK; bank++) begin : g_bank
    assign bank_ar_valid[bank] = ar_valid_q[bank];
    assign bank_aw_valid[bank] = aw_valid_q[bank];
    assign bank_w_valid[bank]  = w_valid_q[bank];
  end

  function automatic logic [LA_W-1:0] ar_line_of(int bank);
    return bank_ar_line[bank*LA_W+:LA_W];
  endfunction

  function automatic logic [LA_W-1:0] aw_line_of(int bank);
    return bank_aw_line[bank*LA_W+:LA_W];
  endfunction

  always @(posedge clk) bank_step();

  task automatic bank_step();
    if (!rst_n) begin
      for (int bank = 0; bank < NBANK; bank++) begin
        ar_valid_q[bank] <= 1'b0;
        aw_valid_q[bank] <= 1'b0;
        w_valid_q[bank]  <= 1'b0;
      end
    end else begin
      for (int bank = 0; bank < NBANK; bank++) begin
        bit ar_free = !ar_valid_q[bank];
        bit aw_free = !aw_valid_q[bank];
        bit w_free = !w_valid_q[bank];

        // AR handshake
        if (ar_valid_q[bank] && axm_ar_ready[bank]) begin
          int slot = bank_ar_mshr[bank*5+:5];
          logic [LA_W-1:0] line = ar_line_of(bank);
          mshr[bank][slot].tag = line_tag.exists(line) ? line_tag[line] : 0;
          mshr[bank][slot].issued = 1'b1;
          if (in_flight_writes.exists(line) && in_flight_writes[line] > 0) hazard_reads++;
          ar_take_cycle[line] = now;
          ar_free = 1'b1;
        end

        // R beats
        if (axm_r_valid[bank]) begin
          int slot = axm_r_mshr[bank*5+:5];
          logic [BEAT_W-1:0] beat = axm_r_data[bank*BEAT_W+:BEAT_W];
          if (!mshr[bank][slot].busy || !mshr[bank][slot].issued) begin
            mismatch($sformatf("bank %0d R beat for idle MSHR %0d", bank, slot));
          end else begin
            bit half_expect = mshr[bank][slot].half ^ (mshr[bank][slot].beats == 1);
            logic [1:0] resp = beat[72:71];
            bit error_expect = (resp == SLVERR) || (resp == DECERR);
            if (axm_r_half[bank] !== half_expect)
              mismatch($sformatf(
                       "bank %0d MSHR %0d half %0d, expected %0d",
                       bank,
                       slot,
                       axm_r_half[bank],
                       half_expect
                       ));
            if (axm_r_last[bank] !== (mshr[bank][slot].beats == 1))
              mismatch($sformatf("bank %0d MSHR %0d last flag wrong", bank, slot));
            if (axm_r_err[bank] !== error_expect)
              mismatch($sformatf(
                       "bank %0d MSHR %0d err %0d for RRESP %0d", bank, slot, axm_r_err[bank], resp
                       ));
            if (axm_r_dec[bank] !== (resp == DECERR))
              mismatch($sformatf(
                       "bank %0d MSHR %0d dec %0d for RRESP %0d", bank, slot, axm_r_dec[bank], resp
                       ));
            if (beat !== pattern(mshr[bank][slot].line, half_expect, mshr[bank][slot].tag, resp))
              mismatch($sformatf(
                       "bank %0d MSHR %0d data: line %h tag %0d half %0d, expected line %h tag %0d",
                       bank,
                       slot,
                       beat[37:0],
                       beat[70:39],
                       beat[38],
                       mshr[bank][slot].line,
                       mshr[bank][slot].tag
                       ));
            if (error_expect) read_errors++;
            mshr[bank][slot].beats++;
            if (mshr[bank][slot].beats == 2) begin
              mshr[bank][slot].busy = 1'b0;
              reads_open_line[mshr[bank][slot].line]--;
              reads_done++;
              reads_completed[bank]++;
            end
          end
        end

        // AW handshake
        if (aw_valid_q[bank] && axm_aw_ready[bank]) begin
          write_t write;
          logic [LA_W-1:0] line = aw_line_of(bank);
          write.line = line;
          write.tag = write_tag_next++;
          line_tag[line] = write.tag;
          write_log[write.tag] = '{
              line: line,
              bank: bank,
              aw_cycle: now,
              b_cycle: -1,
              resp: OKAY
          };
          in_flight_writes[line] = in_flight_writes.exists(line) ? in_flight_writes[line] + 1 : 1;
          bank_writes[bank].push_back(write);
          aw_free = 1'b1;
        end

        // W beats
        if (w_valid_q[bank] && axm_w_ready[bank]) begin
          w_free = 1'b1;
          if (w_beat[bank] == 1) begin
            void'(bank_writes[bank].pop_front());
            w_beat[bank] = 0;
          end else begin
            w_beat[bank] = 1;
          end
        end

        // New AR
        if (ar_free) begin
          bit want;
          logic [LA_W-1:0] line;
          int slot = -1;
          ar_valid_q[bank] <= 1'b0;
          if (directed) begin
            want = force_ar[bank];
            line = force_ar_line[bank];
            force_ar[bank] = 1'b0;
          end else begin
            want = !stop_issue && reads_issued[bank] < read_target && chance(issue_pct);
            line = line_pool[bank][$urandom_range(pool_size-1, 0)];
          end
          // A read never races the same bank's AW that is not yet taken.
          if (aw_valid_q[bank] && !aw_free && aw_line_of(bank) == line) want = 1'b0;
          if (want) begin
            int start = $urandom_range(MSHRS - 1, 0);
            for (int step = 0; step < MSHRS; step++) begin
              int candidate = (start + step) % MSHRS;
              if (slot < 0 && !mshr[bank][candidate].busy) slot = candidate;
            end
          end
          if (want && slot >= 0) begin
            mshr[bank][slot].busy   = 1'b1;
            mshr[bank][slot].issued = 1'b0;
            mshr[bank][slot].line   = line;
            mshr[bank][slot].half   = $urandom_range(1, 0);
            mshr[bank][slot].beats  = 0;
            reads_open_line[line]   = reads_open_line.exists(line) ? reads_open_line[line] + 1 : 1;
            reads_issued[bank]++;
            ar_valid_q[bank] <= 1'b1;
            ar_valid_cycle[bank] = now + 1;
            bank_ar_line[bank*LA_W+:LA_W] <= line;
            bank_ar_half[bank] <= mshr[bank][slot].half;
            bank_ar_mshr[bank*5+:5] <= 5'(slot);
          end
        end

        // New AW
        if (aw_free) begin
          bit want;
          logic [LA_W-1:0] line;
          aw_valid_q[bank] <= 1'b0;
          if (directed) begin
            want = force_aw[bank];
            line = force_aw_line[bank];
            force_aw[bank] = 1'b0;
          end else begin
            want = !stop_issue && writes_issued[bank] < write_target && chance(write_pct) &&
                bank_writes[bank].size() < 3;
            line = line_pool[bank][$urandom_range(pool_size-1, 0)];
            // Reads and writes of one line never overlap in a bank.
            if (reads_open_line.exists(line) && reads_open_line[line] > 0) want = 1'b0;
          end
          if (want) begin
            if (in_flight_writes.exists(line) && in_flight_writes[line] > 0) hazard_writes++;
            writes_issued[bank]++;
            aw_valid_q[bank] <= 1'b1;
            bank_aw_line[bank*LA_W+:LA_W] <= line;
          end
        end

        // W driver
        if (w_free) begin
          w_valid_q[bank] <= 1'b0;
          if (bank_writes[bank].size() > 0 && chance(w_valid_pct)) begin
            write_t write = bank_writes[bank][0];
            w_valid_q[bank] <= 1'b1;
            bank_w_data[bank*BEAT_W+:BEAT_W] <= pattern(
                write.line, w_beat[bank] == 1, write.tag, OKAY
            );
            bank_w_last[bank] <= (w_beat[bank] == 1);
          end
        end
      end
    end
  endtask

  // WRITE FENCES
  // Each bank opens a fence with a scope (one pool line, lines equal in the
  // mask bits, or every write), closes it a few cycles later and waits for
  // done. Banks that open in one cycle share the scope, as the payload is
  // common to the port. The expected done cycle and error are worked out
  // from the write log once done is seen, when every B they depend on is
  // known.
  localparam logic [LA_W-1:0] GROUP_MASK = 38'h0E;
  localparam int FENCE_LIMIT = 20000;

  typedef enum {
    FENCE_IDLE,
    FENCE_OPEN,
    FENCE_WAIT
  } fence_state_t;

  fence_state_t            fence_state                  [NBANK];
  longint                  fence_open_at                [NBANK];
  longint                  fence_close_at               [NBANK];
  longint                  fence_due                    [NBANK];  // cycle the close is driven
  logic         [LA_W-1:0] fence_scope_line             [NBANK];
  logic         [LA_W-1:0] fence_scope_mask             [NBANK];
  int                      fences_done                  [NBANK];
  int                      fence_kinds                  [    3];
  int                      fences_with_error = 0;
  int                      fences_empty = 0;
  int                      fences_b_at_snapshot = 0;
  int                      fences_alloc_at_snapshot = 0;
  int                      fences_written_after = 0;
  int                      fences_same_close = 0;

  function automatic bit in_scope(int bank, write_log_t write);
    return write.bank == bank
        && ((write.line ^ fence_scope_line[bank]) & fence_scope_mask[bank]) == '0;
  endfunction

  function automatic bit fences_finished();
    for (int bank = 0; bank < NBANK; bank++) if (fences_done[bank] < fence_target) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit fences_idle();
    for (int bank = 0; bank < NBANK; bank++) if (fence_state[bank] != FENCE_IDLE) return 1'b0;
    return 1'b1;
  endfunction

  task automatic fence_check(int bank);
    longint close = fence_close_at[bank];
    longint expect_done = close + 3;
    bit expect_error = 1'b0;
    int recorded = 0;
    bit b_at_snapshot = 1'b0;
    bit alloc_at_snapshot = 1'b0;
    bit written_after = 1'b0;
    foreach (write_log[tag]) begin
      write_log_t write = write_log[tag];
      if (!in_scope(bank, write)) continue;
      // Recorded: taken by the cycle after the close and not freed by then.
      if (write.aw_cycle <= close + 1 && !(write.b_cycle >= 0 && write.b_cycle <= close)) begin
        recorded++;
        if (write.b_cycle < 0) begin
          mismatch($sformatf("bank %0d fence done before the B of line %h", bank, write.line));
        end else if (write.b_cycle + 3 > expect_done) begin
          expect_done = write.b_cycle + 3;
        end
        if (write.aw_cycle == close + 1) alloc_at_snapshot = 1'b1;
      end else if (write.aw_cycle > close + 1 && write.b_cycle >= 0 && write.b_cycle <= now - 3) begin
        written_after = 1'b1;
      end
      if (write.b_cycle == close) b_at_snapshot = 1'b1;
      if (write.resp != OKAY && write.b_cycle >= fence_open_at[bank] - 1 && write.b_cycle >= 0
          && write.b_cycle <= now - 3)
        expect_error = 1'b1;
    end
    if (now != expect_done)
      mismatch($sformatf(
               "bank %0d fence closed in cycle %0d with %0d writes done in cycle %0d, expected %0d",
               bank,
               close,
               recorded,
               now,
               expect_done
               ));
    if (fence_err[bank] !== expect_error)
      mismatch($sformatf(
               "bank %0d fence error %0d, expected %0d", bank, fence_err[bank], expect_error));
    fences_with_error += int'(expect_error);
    fences_empty += int'(recorded == 0);
    fences_b_at_snapshot += int'(b_at_snapshot);
    fences_alloc_at_snapshot += int'(alloc_at_snapshot);
    fences_written_after += int'(written_after && fence_scope_mask[bank] == '0);
    fences_done[bank]++;
  endtask

  always @(posedge clk) fence_step();

  task automatic fence_step();
    bit payload_chosen = 1'b0;
    int kind = 0;
    logic [LA_W-1:0] line = '0;
    logic [LA_W-1:0] mask = '0;
    bit closing_all = 1'b1;
    if (!rst_n) begin
      fence_open  <= '0;
      fence_close <= '0;
      fence_line  <= '0;
      fence_mask  <= '0;
      for (int bank = 0; bank < NBANK; bank++) fence_state[bank] = FENCE_IDLE;
      return;
    end
    fence_open  <= '0;
    fence_close <= '0;

    // Done pulses
    for (int bank = 0; bank < NBANK; bank++) begin
      if (fence_done[bank]) begin
        if (fence_state[bank] != FENCE_WAIT)
          mismatch($sformatf("bank %0d fence done unasked", bank));
        else fence_check(bank);
        fence_state[bank] = FENCE_IDLE;
      end else if (fence_state[bank] == FENCE_WAIT && now > fence_close_at[bank] + FENCE_LIMIT) begin
        fail($sformatf("bank %0d fence closed in cycle %0d never done", bank, fence_close_at[bank]
             ));
      end
    end

    // Closes, both banks in one cycle now and then
    for (int bank = 0; bank < NBANK; bank++)
      if (fence_state[bank] != FENCE_OPEN || fence_due[bank] != now) closing_all = 1'b0;
    for (int bank = 0; bank < NBANK; bank++) begin
      if (fence_state[bank] == FENCE_OPEN && fence_due[bank] <= now) begin
        fence_close[bank] <= 1'b1;
        fence_close_at[bank] = now + 1;
        fence_state[bank] = FENCE_WAIT;
      end
    end
    if (NBANK > 1 && closing_all) fences_same_close++;

    // Opens
    for (int bank = 0; bank < NBANK; bank++) begin
      if (fence_state[bank] != FENCE_IDLE || stop_issue || fences_done[bank] >= fence_target
          || !chance(
              20
          ))
        continue;
      if (!payload_chosen) begin
        kind = $urandom_range(2, 0);
        line = line_pool[bank][$urandom_range(pool_size-1, 0)];
        mask = kind == 0 ? '1 : kind == 1 ? GROUP_MASK : '0;
        payload_chosen = 1'b1;
        fence_line <= line;
        fence_mask <= mask;
      end else if (kind == 0) begin
        continue;
      end
      fence_open[bank] <= 1'b1;
      fence_open_at[bank] = now + 1;
      fence_scope_line[bank] = line;
      fence_scope_mask[bank] = mask;
      fence_due[bank] = now + 1 + $urandom_range(12, 1);
      fence_state[bank] = FENCE_OPEN;
      fence_kinds[kind]++;
    end
    // Both banks close together for a share of the all-writes fences
    if (NBANK > 1 && fence_state[0] == FENCE_OPEN && fence_state[1] == FENCE_OPEN
        && fence_scope_mask[0] == '0 && fence_scope_mask[1] == '0)
      fence_due[1] = fence_due[0];
  endtask

  // CYCLE COUNT
  always @(posedge clk) begin
    if (rst_n) now <= now + 1;
  end

  // TEST SEQUENCES
  function automatic bit quiet();
    bit busy = 1'b0;
    for (int bank = 0; bank < NBANK; bank++) begin
      for (int slot = 0; slot < MSHRS; slot++) busy |= mshr[bank][slot].busy;
      busy |= bank_writes[bank].size() > 0 || ar_valid_q[bank] || aw_valid_q[bank];
    end
    return !busy && read_jobs.size() == 0 && write_jobs.size() == 0 && err_expect.size() == 0
        && fences_idle();
  endfunction

  task automatic wait_quiet(int limit);
    int waited = 0;
    while (!quiet()) begin
      @(posedge clk);
      waited++;
      if (waited > limit) fail("traffic did not drain");
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic run_dr13();
    // Both banks raise bank_ar_valid in the same cycle. The AR port register
    // puts the first AR on the port in the next cycle and the second one
    // cycle after it.
    ar_ready_pct = 100;
    for (int round = 0; round < 20; round++) begin
      longint raised;
      longint first;
      longint second;
      logic [LA_W-1:0] lines[NBANK];
      wait_quiet(2000);
      @(negedge clk);
      for (int bank = 0; bank < NBANK; bank++) begin
        lines[bank] = line_pool[bank][round%pool_size];
        force_ar[bank] = 1'b1;
        force_ar_line[bank] = lines[bank];
        port_ar_cycle.delete(lines[bank]);
      end
      @(posedge clk);
      #1;
      raised = now;
      repeat (6) @(posedge clk);
      first = port_ar_cycle.exists(lines[0]) ? port_ar_cycle[lines[0]] - raised : -1;
      second = (NBANK > 1 && port_ar_cycle.exists(lines[NBANK-1])) ?
          port_ar_cycle[lines[NBANK-1]] - raised : -1;
      if (round < 3 && NBANK > 1)
        $display(
            "dr13 round %0d: bank_ar_valid in cycle %0d, AR for bank 0 +%0d, bank 1 +%0d",
            round,
            raised,
            first,
            second
        );
      else if (round < 3)
        $display("dr13 round %0d: bank_ar_valid in cycle %0d, AR +%0d", round, raised, first);
      if (NBANK > 1) begin
        if (!((first == 1 && second == 2) || (first == 2 && second == 1)))
          mismatch($sformatf("dr13: AR cycles +%0d and +%0d, expected +1 and +2", first, second));
      end else if (first != 1) begin
        mismatch($sformatf("dr13: AR cycle +%0d, expected +1", first));
      end
    end
    wait_quiet(5000);
  endtask

  task automatic run_hazard();
    // A write to line X is held at the memory without B. An AR and a second
    // AW to X must wait for that B while the other bank's reads go on.
    latency_max  = 10;
    ar_ready_pct = 100;
    r_send_pct   = 100;
    for (int round = 0; round < 6; round++) begin
      logic [LA_W-1:0] line = line_pool[0][round%pool_size];
      int other_before;
      hold_write(line);
      @(negedge clk);
      force_ar[0] = 1'b1;
      force_ar_line[0] = line;
      other_before = port_ar_count[NBANK-1];
      for (int index = 0; index < 8 && NBANK > 1; index++) begin
        @(negedge clk);
        force_ar[NBANK-1] = 1'b1;
        force_ar_line[NBANK-1] = line_pool[NBANK-1][index%pool_size];
        @(negedge clk);
      end
      @(negedge clk);
      if (round % 2 == 1) begin
        force_aw[0] = 1'b1;
        force_aw_line[0] = line;
      end
      repeat (60) @(posedge clk);
      if (port_ar_cycle.exists(line)) mismatch("hazard: AR issued while the write awaits B");
      if (port_aw_cycle.exists(line)) mismatch("hazard: second AW issued before B");
      if (NBANK > 1 && port_ar_count[NBANK-1] - other_before != 8)
        mismatch($sformatf(
                 "hazard: other bank issued %0d of 8 reads while one was held",
                 port_ar_count[NBANK-1] - other_before
                 ));
      @(negedge clk);
      b_cycle.delete(line);
      hold_b = 1'b0;
      repeat (40) @(posedge clk);
      if (!port_ar_cycle.exists(line)) mismatch("hazard: held AR not issued after B");
      else if (port_ar_cycle[line] <= b_cycle[line]) mismatch("hazard: AR issued before the B");
      else if (round < 2)
        $display(
            "hazard round %0d: B in cycle %0d, held AR issued in cycle %0d",
            round,
            b_cycle[line],
            port_ar_cycle[line]
        );
      if (round % 2 == 1 && !port_aw_cycle.exists(line))
        mismatch("hazard: held AW not issued after B");
    end

    // The AR is taken in the cycle its write's B is on the port. It must
    // not wait for that B again.
    for (int round = 0; round < 4; round++) begin
      logic [LA_W-1:0] line = line_pool[0][round%pool_size];
      hold_write(line);
      @(negedge clk);
      b_cycle.delete(line);
      hold_b = 1'b0;
      force_ar[0] = 1'b1;
      force_ar_line[0] = line;
      repeat (3) @(posedge clk);
      #1;
      if (!b_cycle.exists(line) || b_cycle[line] != ar_take_cycle[line])
        mismatch("hazard: AR capture and B not in the same cycle");
      repeat (20) @(posedge clk);
      if (!port_ar_cycle.exists(line)) mismatch("hazard: AR taken with the B never issued");
    end
    wait_quiet(5000);
  endtask

  task automatic run_hazard_pass();
    // A read held behind a write to its line must not hold back the bank's
    // next read of another line. A second read of the held line waits
    // behind the first and goes after it.
    latency_max  = 10;
    ar_ready_pct = 100;
    r_send_pct   = 100;
    for (int round = 0; round < 6; round++) begin
      logic [LA_W-1:0] line = line_pool[0][round%pool_size];
      logic [LA_W-1:0] other = line_pool[0][(round+1)%pool_size];
      logic [5:0] first_id;
      logic [5:0] second_id;
      hold_write(line);
      port_ar_cycle.delete(other);
      port_ar_ids.delete(line);
      @(negedge clk);
      force_ar[0] = 1'b1;
      force_ar_line[0] = line;
      repeat (2) @(negedge clk);
      first_id = {1'b0, bank_ar_mshr[4:0]};
      repeat (4) @(negedge clk);
      force_ar[0] = 1'b1;
      force_ar_line[0] = other;
      repeat (12) @(posedge clk);
      if (!port_ar_cycle.exists(other))
        mismatch("hazard_pass: read of another line held behind a waiting read");
      if (port_ar_cycle.exists(line)) mismatch("hazard_pass: AR issued while the write awaits B");
      if (round % 2 == 0) begin
        @(negedge clk);
        force_ar[0] = 1'b1;
        force_ar_line[0] = line;
        repeat (2) @(negedge clk);
        second_id = {1'b0, bank_ar_mshr[4:0]};
        repeat (12) @(posedge clk);
        if (port_ar_cycle.exists(line))
          mismatch("hazard_pass: second read of the held line passed the first");
      end
      @(negedge clk);
      b_cycle.delete(line);
      hold_b = 1'b0;
      repeat (40) @(posedge clk);
      if (!port_ar_ids.exists(line) || port_ar_ids[line].size() != (round % 2 == 0 ? 2 : 1)) begin
        mismatch("hazard_pass: held reads not issued after B");
      end else begin
        if (port_ar_ids[line][0] != first_id)
          mismatch("hazard_pass: reads of one line left out of order");
        if (round % 2 == 0 && port_ar_ids[line][1] != second_id)
          mismatch("hazard_pass: reads of one line left out of order");
        if (round < 2)
          $display(
              "hazard_pass round %0d: other line AR in cycle %0d, held AR in cycle %0d",
              round,
              port_ar_cycle[other],
              port_ar_cycle[line]
          );
      end
    end
    wait_quiet(5000);
  endtask

  task automatic fence_summary();
    $display("fences done %p, by scope (line, group, all) %p", fences_done, fence_kinds);
    $display("fences with an error %0d, with nothing to wait for %0d", fences_with_error,
             fences_empty);
    $display("fences with a B in the close cycle %0d, with a write taken in the cycle after %0d",
             fences_b_at_snapshot, fences_alloc_at_snapshot);
    $display("all-writes fences with later writes answered before done %0d, closed together %0d",
             fences_written_after, fences_same_close);
    for (int bank = 0; bank < NBANK; bank++)
      if (fences_done[bank] < fence_target)
        mismatch($sformatf(
                 "bank %0d finished %0d of %0d fences", bank, fences_done[bank], fence_target));
    foreach (fence_kinds[kind])
      if (fence_kinds[kind] == 0) mismatch("a fence scope was never used");
    if (fences_with_error == 0 || fences_empty == 0 || fences_b_at_snapshot == 0
        || fences_alloc_at_snapshot == 0 || fences_written_after == 0
        || (NBANK > 1 && fences_same_close == 0))
      mismatch("a fence case was not reached");
  endtask

  int resets = 0;

  task automatic reset_in_traffic();
    // Everything in flight is dropped with the reset. Memory keeps the
    // writes that had their B, so the banks' view restarts from it.
    @(negedge clk);
    rst_n = 1'b0;
    repeat ($urandom_range(3, 1)) @(negedge clk);
    read_jobs.delete();
    write_jobs.delete();
    aw_queue.delete();
    w_queue.delete();
    foreach (read_open[id]) read_open[id] = 1'b0;
    foreach (write_open[id]) write_open[id] = 1'b0;
    port_writes.delete();
    in_flight_writes.delete();
    err_expect.delete();
    reads_open_line.delete();
    for (int bank = 0; bank < NBANK; bank++) begin
      for (int slot = 0; slot < MSHRS; slot++) mshr[bank][slot].busy = 1'b0;
      bank_writes[bank].delete();
      w_beat[bank] = 0;
      reads_issued[bank] = reads_completed[bank];
      writes_issued[bank] = writes_completed[bank];
    end
    line_tag = memory_tag;
    rst_n = 1'b1;
    resets++;
  endtask

  task automatic hold_write(logic [LA_W-1:0] line);
    wait_quiet(5000);
    hold_b = 1'b1;
    hold_b_line = line;
    port_ar_cycle.delete(line);
    port_aw_cycle.delete(line);
    @(negedge clk);
    force_aw[0] = 1'b1;
    force_aw_line[0] = line;
    repeat (40) @(posedge clk);
    if (!port_aw_cycle.exists(line)) fail("hazard: first write never reached the port");
    port_aw_cycle.delete(line);
  endtask

  initial begin
    for (int bank = 0; bank < NBANK; bank++) begin
      force_ar[bank] = 1'b0;
      force_aw[bank] = 1'b0;
      w_beat[bank] = 0;
      reads_issued[bank] = 0;
      writes_issued[bank] = 0;
      reads_completed[bank] = 0;
      writes_completed[bank] = 0;
      port_ar_count[bank] = 0;
      for (int slot = 0; slot < MSHRS; slot++) mshr[bank][slot].busy = 1'b0;
    end
    #1;
    for (int bank = 0; bank < NBANK; bank++) begin
      for (int index = 0; index < pool_size; index++) begin
        logic [LA_W-1:0] line;
        line = {$urandom(), $urandom()};
        if (NBANK > 1) line[0] = bank[0];
        line_pool[bank].push_back(line);
      end
    end

    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    if (test_name == "dr13") begin
      directed = 1'b1;
      run_dr13();
    end else if (test_name == "hazard") begin
      directed = 1'b1;
      run_hazard();
    end else if (test_name == "hazard_pass") begin
      directed = 1'b1;
      run_hazard_pass();
    end else begin
      while (!(reads_done >= read_target * NBANK && writes_done >= write_target * NBANK
               && fences_finished())) begin
        @(posedge clk);
        if (now > max_cycles) break;
        if (test_name == "reset" && resets < 4 && now >= 3000 * (resets + 1)) reset_in_traffic();
      end
      if (test_name == "reset" && resets < 4) mismatch("traffic ended before every reset was made");
      stop_issue = 1'b1;
      wait_quiet(20000);
      if (reads_done < read_target * NBANK || writes_done < write_target * NBANK)
        mismatch($sformatf("only %0d reads and %0d writes completed", reads_done, writes_done));
      if (read_target > 0 && write_target > 0 && (hazard_reads == 0 || hazard_writes == 0))
        mismatch("random traffic made no read or write hazard");
      if (r_error_pct > 0 && read_errors == 0) mismatch("no read error was injected");
      if (w_beats > 0) begin
        int rate;
        rate = int'((100 * longint'(w_beats)) / (last_w_cycle - first_w_cycle + 1));
        $display("W channel busy %0d%% of the cycles from the first to the last beat", rate);
        if (rate < min_w_rate) mismatch($sformatf("W channel below %0d%%", min_w_rate));
      end
      if (b_error_pct > 0 && write_errors == 0) mismatch("no write error was injected");
      if (fence_target > 0) fence_summary();
    end

    $display("cycles %0d, reads %0d (%0d error beats), writes %0d (%0d error B)", now, reads_done,
             read_errors, writes_done, write_errors);
    $display("reads behind a write %0d, writes behind a write %0d, resets %0d", hazard_reads,
             hazard_writes, resets);
    if (errors > 0) fail($sformatf("%0d mismatches", errors));
    passed = 1'b1;
    $finish;
  end

  // Printed after the simulator's $finish message, so that it is the last
  // line of the log.
  final if (passed) $display("TEST PASSED");

  always @(posedge clk) begin
    if (now > max_cycles + 30000) fail($sformatf("watchdog expired after %0d cycles", now));
  end

endmodule
