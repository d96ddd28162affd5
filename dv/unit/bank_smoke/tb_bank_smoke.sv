// Directed bring-up testbench for one bank with simple core, crossbar and memory models.
module tb_bank_smoke;

  localparam int BANKS = 1;
  localparam int SETS = 4;
  localparam int NCORE = 8;
  localparam int WATCHDOG = 40000;

  typedef logic [37:0] line_t;
  typedef logic [511:0] data_t;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // BANK PINS
  logic         bank_req_open;
  logic [  9:0] bank_src_ok;
  logic         xbar_req_valid = 0;
  logic [  3:0] xbar_req_src = 0;
  logic [  2:0] xbar_req_opcode = 0;
  logic [ 43:0] xbar_req_addr = 0;
  logic [  5:0] xbar_req_txn = 0;
  logic         bank_rspd_valid;
  logic [  3:0] bank_rspd_dest;
  logic [  2:0] bank_rspd_opcode;
  logic [  1:0] bank_rspd_status;
  logic [  5:0] bank_rspd_txn;
  logic [  6:0] bank_rspd_ctag;
  logic         bank_rspd_half;
  logic         bank_rspd_last;
  logic [255:0] bank_rspd_data;
  logic         bank_rspc_valid;
  logic [  3:0] bank_rspc_dest;
  logic [  2:0] bank_rspc_opcode;
  logic [  1:0] bank_rspc_status;
  logic [  5:0] bank_rspc_txn;
  logic [  6:0] bank_rspc_ctag;
  logic [  9:0] xbar_rsp_free = 0;
  logic [  7:0] xbar_wback_free = 0;
  logic         bank_snp_valid;
  logic [  2:0] bank_snp_core;
  logic [  0:0] bank_snp_opcode;
  logic [ 37:0] bank_snp_addr;
  logic [  7:0] bank_snp_stag;
  logic [  7:0] bank_srsp_ready;
  logic         xbar_srsp_valid = 0;
  logic [  2:0] xbar_srsp_core = 0;
  logic [  2:0] xbar_srsp_opcode = 0;
  logic [ 37:0] xbar_srsp_addr = 0;
  logic [  7:0] xbar_srsp_stag = 0;
  logic [  5:0] xbar_srsp_txn = 0;
  logic         xbar_srsp_last = 0;
  logic [255:0] xbar_srsp_data = 0;
  logic [  7:0] xbar_ack_valid = 0;
  logic [ 39:0] xbar_ack_tracker = 0;
  logic         bank_ar_valid;
  logic [ 37:0] bank_ar_line;
  logic         bank_ar_half;
  logic [  4:0] bank_ar_mshr;
  logic         axm_r_valid = 0;
  logic [  4:0] axm_r_mshr = 0;
  logic         axm_r_half = 0;
  logic         axm_r_last = 0;
  logic         axm_r_err = 0;
  logic         axm_r_dec = 0;
  logic [255:0] axm_r_data = 0;
  logic         bank_aw_valid;
  logic [ 37:0] bank_aw_line;
  logic         bank_w_valid;
  logic [255:0] bank_w_data;
  logic         bank_w_last;
  logic         bank_init_done;
  logic [  3:0] bank_err_valid;
  logic [ 11:0] bank_err_type;
  logic [151:0] bank_err_line;
  logic [ 31:0] bank_err_syndrome;
  logic         bank_scrub_pass;
  logic [ 12:0] bank_perf_event;
  logic         bank_mnt_take;
  logic         bank_mnt_done;
  logic [  1:0] bank_mnt_status;
  logic         bank_miss_valid;
  logic [  2:0] bank_miss_core;
  logic [ 37:0] bank_miss_line;
  logic [  5:0] bank_mshr_used;

  cl2_bank #(
      .BANKS      (BANKS),
      .SETS       (SETS),
      .HAS_ECC    (1),
      .HAS_ATOMICS(1)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_bank_id      (2'd0),
      .bank_req_open    (bank_req_open),
      .bank_src_ok      (bank_src_ok),
      .xbar_req_valid   (xbar_req_valid),
      .xbar_req_src     (xbar_req_src),
      .xbar_req_opcode  (xbar_req_opcode),
      .xbar_req_addr    (xbar_req_addr),
      .xbar_req_txn     (xbar_req_txn),
      .xbar_req_amo_op  (4'd0),
      .xbar_req_amo_size(1'b0),
      .xbar_req_amo_data(64'd0),
      .xbar_req_wdata   (512'd0),
      .xbar_req_wstrb   (64'd0),
      .bank_rspd_valid  (bank_rspd_valid),
      .bank_rspd_dest   (bank_rspd_dest),
      .bank_rspd_opcode (bank_rspd_opcode),
      .bank_rspd_status (bank_rspd_status),
      .bank_rspd_txn    (bank_rspd_txn),
      .bank_rspd_ctag   (bank_rspd_ctag),
      .bank_rspd_half   (bank_rspd_half),
      .bank_rspd_last   (bank_rspd_last),
      .bank_rspd_data   (bank_rspd_data),
      .bank_rspc_valid  (bank_rspc_valid),
      .bank_rspc_dest   (bank_rspc_dest),
      .bank_rspc_opcode (bank_rspc_opcode),
      .bank_rspc_status (bank_rspc_status),
      .bank_rspc_txn    (bank_rspc_txn),
      .bank_rspc_ctag   (bank_rspc_ctag),
      .xbar_rsp_free    (xbar_rsp_free),
      .xbar_wback_free  (xbar_wback_free),
      .bank_snp_valid   (bank_snp_valid),
      .bank_snp_core    (bank_snp_core),
      .bank_snp_opcode  (bank_snp_opcode),
      .bank_snp_addr    (bank_snp_addr),
      .bank_snp_stag    (bank_snp_stag),
      .xbar_snp_ready   (8'hff),
      .bank_srsp_ready  (bank_srsp_ready),
      .xbar_srsp_valid  (xbar_srsp_valid),
      .xbar_srsp_core   (xbar_srsp_core),
      .xbar_srsp_opcode (xbar_srsp_opcode),
      .xbar_srsp_addr   (xbar_srsp_addr),
      .xbar_srsp_stag   (xbar_srsp_stag),
      .xbar_srsp_txn    (xbar_srsp_txn),
      .xbar_srsp_last   (xbar_srsp_last),
      .xbar_srsp_data   (xbar_srsp_data),
      .xbar_ack_valid   (xbar_ack_valid),
      .xbar_ack_tracker (xbar_ack_tracker),
      .bank_ar_valid    (bank_ar_valid),
      .bank_ar_line     (bank_ar_line),
      .bank_ar_half     (bank_ar_half),
      .bank_ar_mshr     (bank_ar_mshr),
      .axm_ar_ready     (1'b1),
      .axm_r_valid      (axm_r_valid),
      .axm_r_mshr       (axm_r_mshr),
      .axm_r_half       (axm_r_half),
      .axm_r_last       (axm_r_last),
      .axm_r_err        (axm_r_err),
      .axm_r_dec        (axm_r_dec),
      .axm_r_data       (axm_r_data),
      .bank_aw_valid    (bank_aw_valid),
      .bank_aw_line     (bank_aw_line),
      .axm_aw_ready     (1'b1),
      .bank_w_valid     (bank_w_valid),
      .bank_w_data      (bank_w_data),
      .bank_w_last      (bank_w_last),
      .axm_w_ready      (1'b1),
      .ctl_part_mask    ('0),
      .ctl_mask_write   (1'b0),
      .ctl_scrub_interval('0),
      .bank_init_done   (bank_init_done),
      .bank_err_valid   (bank_err_valid),
      .bank_err_type    (bank_err_type),
      .bank_err_line    (bank_err_line),
      .bank_err_syndrome(bank_err_syndrome),
      .bank_scrub_pass  (bank_scrub_pass),
      .bank_perf_event  (bank_perf_event),
      .mnt_req_valid    (1'b0),
      .mnt_req_op       ('0),
      .mnt_req_line     ('0),
      .mnt_req_set      ('0),
      .mnt_req_way      ('0),
      .bank_mnt_take    (bank_mnt_take),
      .bank_mnt_done    (bank_mnt_done),
      .bank_mnt_status  (bank_mnt_status),
      .bank_miss_valid  (bank_miss_valid),
      .bank_miss_core   (bank_miss_core),
      .bank_miss_line   (bank_miss_line),
      .bank_mshr_used   (bank_mshr_used)
  );

  // FAILURE
  task automatic fail(string why);
    $display("TEST FAILED: [%0d] %s", cycle, why);
    $fatal(1, why);
  endtask

  always @(posedge clk) if (cycle > WATCHDOG) fail("watchdog");

  // MEMORY MODEL
  // Memory starts with a pattern that names the line, so a wrong line is seen.
  data_t mem[line_t];
  data_t golden[line_t];
  int    ar_count[line_t];
  int    aw_count[line_t];

  function automatic data_t initial_data(line_t line);
    data_t d;
    for (int w = 0; w < 8; w++) d[w*64+:64] = {16'hf000, 10'd0, line} + 64'(w);
    return d;
  endfunction

  function automatic data_t mem_read(line_t line);
    if (!mem.exists(line)) mem[line] = initial_data(line);
    return mem[line];
  endfunction

  function automatic data_t latest(line_t line);
    if (!golden.exists(line)) golden[line] = initial_data(line);
    return golden[line];
  endfunction

  typedef struct {
    longint due;
    line_t line;
    logic half;
    logic [4:0] mshr;
  } read_t;
  read_t reads[$];
  int    r_beat = 0;
  line_t aw_q[$];
  logic [255:0] w_half0;
  logic w_second = 0;

  always @(posedge clk) begin
    axm_r_valid <= 1'b0;
    if (rst_n && bank_ar_valid) begin
      read_t rd;
      rd.due  = cycle + 20;
      rd.line = bank_ar_line;
      rd.half = bank_ar_half;
      rd.mshr = bank_ar_mshr;
      reads.push_back(rd);
      ar_count[bank_ar_line]++;
    end
    if (reads.size() > 0 && reads[0].due <= cycle) begin
      data_t d;
      logic  half;
      d = mem_read(reads[0].line);
      half = (r_beat == 0) ? reads[0].half : !reads[0].half;
      axm_r_valid <= 1'b1;
      axm_r_mshr  <= reads[0].mshr;
      axm_r_half  <= half;
      axm_r_last  <= (r_beat == 1);
      axm_r_err   <= 1'b0;
      axm_r_data  <= half ? d[511:256] : d[255:0];
      if (r_beat == 1) begin
        r_beat = 0;
        void'(reads.pop_front());
      end else r_beat = 1;
    end
    if (rst_n && bank_aw_valid) begin
      aw_q.push_back(bank_aw_line);
      aw_count[bank_aw_line]++;
    end
    if (rst_n && bank_w_valid) begin
      if (!w_second) begin
        w_half0  = bank_w_data;
        w_second = 1;
        if (bank_w_last) fail("W last on the first beat");
      end else begin
        if (!bank_w_last) fail("W second beat without last");
        if (aw_q.size() == 0) fail("W without AW");
        mem[aw_q.pop_front()] = {bank_w_data, w_half0};
        w_second = 0;
      end
    end
  end

  // L1 MODEL
  typedef enum {
    L1_I,
    L1_S,
    L1_E,
    L1_M
  } mesi_t;
  mesi_t state  [NCORE][line_t];
  data_t l1_data[NCORE][line_t];

  function automatic mesi_t st(int c, line_t line);
    return state[c].exists(line) ? state[c][line] : L1_I;
  endfunction

  // SRSP messages waiting at each core, sent in order.
  typedef struct {
    logic [2:0] opcode;
    line_t      line;
    logic [7:0] stag;
    logic [5:0] txn;
    data_t      data;
  } srsp_t;
  srsp_t srsp_q[NCORE][$];
  int snoops_seen[NCORE];
  int snoops_on[line_t];

  // SNOOPS
  // The L1 answers at once with the state it holds, dirty data when in M.
  always @(posedge clk) begin
    if (rst_n && bank_snp_valid) begin
      int c;
      line_t line;
      srsp_t msg;
      mesi_t s;
      c = bank_snp_core;
      line = bank_snp_addr;
      s = st(c, line);
      snoops_seen[c]++;
      snoops_on[line]++;
      msg.line = line;
      msg.stag = bank_snp_stag;
      msg.txn  = 0;
      msg.data = l1_data[c].exists(line) ? l1_data[c][line] : '0;
      if (bank_snp_opcode == 1'b0) begin
        msg.opcode = (s == L1_M) ? 3'd3 : (s == L1_I) ? 3'd0 : 3'd1;
        if (s != L1_I) state[c][line] = L1_S;
      end else begin
        msg.opcode = (s == L1_M) ? 3'd2 : 3'd0;
        state[c][line] = L1_I;
      end
      srsp_q[c].push_back(msg);
    end
  end

  // SRSP DRIVER
  int srsp_core = -1;
  int srsp_beat = 0;

  always @(posedge clk) begin
    xbar_srsp_valid <= 1'b0;
    if (rst_n) begin
      if (srsp_core < 0) begin
        for (int c = 0; c < NCORE; c++) begin
          if (srsp_core < 0 && srsp_q[c].size() > 0 && bank_srsp_ready[c]) srsp_core = c;
        end
        srsp_beat = 0;
      end
      if (srsp_core >= 0) begin
        srsp_t msg;
        logic  two;
        msg = srsp_q[srsp_core][0];
        two = (msg.opcode == 3'd2) || (msg.opcode == 3'd3) || (msg.opcode == 3'd4);
        xbar_srsp_valid  <= 1'b1;
        xbar_srsp_core   <= 3'(srsp_core);
        xbar_srsp_opcode <= msg.opcode;
        xbar_srsp_addr   <= msg.line;
        xbar_srsp_stag   <= msg.stag;
        xbar_srsp_txn    <= msg.txn;
        xbar_srsp_data   <= (srsp_beat == 0) ? msg.data[255:0] : msg.data[511:256];
        xbar_srsp_last   <= !two || (srsp_beat == 1);
        if (!two || srsp_beat == 1) begin
          void'(srsp_q[srsp_core].pop_front());
          srsp_core = -1;
        end else srsp_beat = 1;
      end
    end
  end

  // RESPONSES
  // Each message frees its slot two cycles after its last beat. A grant is
  // acknowledged three cycles after its last beat.
  typedef struct {
    bit    done;
    logic [2:0] opcode;
    logic [1:0] status;
    logic [5:0] txn;
    data_t data;
    longint first_beat;
  } rsp_t;
  rsp_t rsp[NCORE];
  logic [255:0] beat0[NCORE];
  logic beat0_half[NCORE];
  longint free_at[$];
  int free_dest[$];  // destination, plus WBACK_FREE for a WbAck slot
  localparam int WBACK_FREE = 16;
  longint ack_at[$];
  int ack_core[$];
  int ack_trk[$];

  always @(posedge clk) begin
    xbar_rsp_free  <= '0;
    xbar_wback_free <= '0;
    xbar_ack_valid <= '0;
    if (rst_n && bank_rspd_valid) begin
      int c;
      c = bank_rspd_dest;
      if (!bank_rspd_last) begin
        beat0[c] = bank_rspd_data;
        beat0_half[c] = bank_rspd_half;
        rsp[c].first_beat = cycle;
      end else begin
        if (bank_rspd_half == beat0_half[c]) fail("both beats carry the same half");
        rsp[c].data   = bank_rspd_half ? {bank_rspd_data, beat0[c]} : {beat0[c], bank_rspd_data};
        rsp[c].opcode = bank_rspd_opcode;
        rsp[c].status = bank_rspd_status;
        rsp[c].done   = 1;
        free_at.push_back(cycle + 2);
        free_dest.push_back(c);
        ack_at.push_back(cycle + 3);
        ack_core.push_back(c);
        ack_trk.push_back(int'(bank_rspd_ctag[4:0]));
      end
    end
    if (rst_n && bank_rspc_valid) begin
      int c;
      c = bank_rspc_dest;
      rsp[c].opcode = bank_rspc_opcode;
      rsp[c].status = bank_rspc_status;
      rsp[c].txn = bank_rspc_txn;
      rsp[c].done = 1;
      rsp[c].first_beat = cycle;
      free_at.push_back(cycle + 2);
      free_dest.push_back((bank_rspc_opcode == 3'd3) ? c + WBACK_FREE : c);
      if (bank_rspc_opcode == 3'd2) begin
        ack_at.push_back(cycle + 3);
        ack_core.push_back(c);
        ack_trk.push_back(int'(bank_rspc_ctag[4:0]));
      end
    end
    while (free_at.size() > 0 && free_at[0] <= cycle) begin
      void'(free_at.pop_front());
      if (free_dest[0] >= WBACK_FREE) xbar_wback_free[free_dest[0]-WBACK_FREE] <= 1'b1;
      else xbar_rsp_free[free_dest[0]] <= 1'b1;
      void'(free_dest.pop_front());
    end
    if (ack_at.size() > 0 && ack_at[0] <= cycle) begin
      int c;
      c = ack_core[0];
      void'(ack_at.pop_front());
      void'(ack_core.pop_front());
      xbar_ack_valid[c] <= 1'b1;
      xbar_ack_tracker[c*5+:5] <= 5'(ack_trk.pop_front());
    end
    if (rst_n && bank_err_valid != 0)
      fail($sformatf("error event on ports %b, types %h", bank_err_valid, bank_err_type));
  end

  // REQUEST DRIVER
  // A request waits for an open window and the registered eligibility of its
  // core, like the crossbar arbiter.
  bit           req_pending = 0;
  int           req_core;
  logic   [1:0] req_op;
  line_t        req_line;
  longint       req_p0;

  always @(posedge clk) begin
    xbar_req_valid <= 1'b0;
    if (rst_n && req_pending && bank_req_open && !xbar_req_valid && bank_src_ok[req_core]) begin
      xbar_req_valid  <= 1'b1;
      xbar_req_src    <= 4'(req_core);
      xbar_req_opcode <= req_op;
      xbar_req_addr   <= {req_line, 6'd0};
      xbar_req_txn    <= 6'(cycle);
      req_pending = 0;
      req_p0 = cycle + 1;
    end
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Issue one request, wait for its answer and check the data.
  task automatic request(int c, logic [1:0] op, line_t line, output longint latency);
    rsp[c].done = 0;
    req_core = c;
    req_op = op;
    req_line = line;
    req_pending = 1;
    while (!rsp[c].done) @(posedge clk);
    latency = rsp[c].first_beat - req_p0;
    if (rsp[c].status != 2'd0)
      fail($sformatf("core %0d line %h status %0d", c, line, rsp[c].status));
    if (op == 2'd2 && rsp[c].opcode == 3'd2) begin
      state[c][line] = L1_E;
    end else begin
      if (rsp[c].data !== latest(line))
        fail($sformatf("core %0d line %h data %h expected %h", c, line, rsp[c].data, latest(line)));
      if (rsp[c].opcode == 3'd1) state[c][line] = L1_E;
      else if (rsp[c].opcode == 3'd0) state[c][line] = L1_S;
      else fail($sformatf("core %0d line %h opcode %0d", c, line, rsp[c].opcode));
      l1_data[c][line] = rsp[c].data;
    end
    wait_cycles(4);
  endtask

  task automatic store(int c, line_t line, logic [63:0] value);
    if (!(st(c, line) inside {L1_E, L1_M})) fail("store without ownership");
    l1_data[c][line][63:0] = value;
    golden[line] = l1_data[c][line];
    state[c][line] = L1_M;
  endtask

  // Release a line with WriteBack or Evict and wait for its WbAck.
  task automatic release_line(int c, line_t line);
    srsp_t msg;
    msg.opcode = (st(c, line) == L1_M) ? 3'd4 : 3'd5;
    msg.line = line;
    msg.stag = 0;
    msg.txn = 6'd9;
    msg.data = l1_data[c][line];
    rsp[c].done = 0;
    state[c][line] = L1_I;
    srsp_q[c].push_back(msg);
    while (!rsp[c].done) @(posedge clk);
    if (rsp[c].opcode != 3'd3 || rsp[c].txn != 6'd9) fail("WbAck missing or with a wrong ID");
    wait_cycles(4);
  endtask

  function automatic line_t line_in_set(int set, int n);
    return line_t'((n + 1) * 64 * SETS + set);
  endfunction

  // DIRECTED SEQUENCE
  bit passed = 0;

  initial begin
    longint lat;
    line_t a;
    int snoops_before;
    wait_cycles(5);
    rst_n = 1'b1;
    while (!bank_init_done) @(posedge clk);
    wait_cycles(4);
    a = line_in_set(1, 100);

    // ReadShared miss, fill, then a hit after the line was released
    request(0, 2'd0, a, lat);
    if (ar_count[a] != 1) fail("miss did not read memory once");
    $display("miss: P0 to first beat %0d cycles", lat);
    release_line(0, a);
    request(1, 2'd0, a, lat);
    if (ar_count[a] != 1) fail("hit read memory");
    if (lat > 8) fail($sformatf("hit took %0d cycles from P0", lat));
    $display("hit: P0 to first beat %0d cycles", lat);

    // ReadUnique with a snoop to the owner, which returns dirty data
    store(1, a, 64'h1111_2222_3333_4444);
    snoops_before = snoops_seen[1];
    request(2, 2'd1, a, lat);
    if (snoops_seen[1] != snoops_before + 1) fail("owner was not snooped");
    if (st(1, a) != L1_I) fail("owner kept its copy");
    if (ar_count[a] != 1) fail("snooped data was read from memory");

    // WriteBack, then another core reads the written data from the L2
    store(2, a, 64'h5555_6666_7777_8888);
    release_line(2, a);
    request(3, 2'd0, a, lat);
    if (ar_count[a] != 1) fail("data after a WriteBack came from memory");

    // Sixteen new lines of the set evict the line, which is dirty in the L2
    // and held by core 3, so it is back-invalidated and written back
    snoops_before = snoops_seen[3];
    for (int n = 0; n < 16; n++) request(4 + n % 4, 2'd0, line_in_set(1, n), lat);
    wait_cycles(60);
    if (snoops_seen[3] != snoops_before + 1) fail("victim was not back-invalidated");
    if (st(3, a) != L1_I) fail("victim copy kept");
    if (aw_count[a] != 1) fail("dirty victim not written back once");
    if (mem[a] !== latest(a)) fail("written-back data wrong");

    // The evicted line reads memory again and finds the written data
    request(0, 2'd0, a, lat);
    if (ar_count[a] != 2) fail("evicted line not read again");

    $display("snoops seen: %p", snoops_seen);
    passed = 1;
    $finish;
  end

  // The verdict is the last line of the log, after the simulator's own.
  final if (passed) $display("TEST PASSED");

endmodule
