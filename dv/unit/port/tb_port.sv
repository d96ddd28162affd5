// Unit testbench for the core port adapters and the crossbar with bank models.
module tb_port;

  parameter int BANKS = 4;
  parameter int SETS = 16;

  localparam int N = 8;
  localparam int NSRC = 10;
  localparam int BEAT = 256;
  localparam int RSP_SLOTS = 3;  // message slots per core and bank
  localparam int SET_W = $clog2(SETS);
  localparam int BANK_W = (BANKS > 1) ? $clog2(BANKS) : 0;
  localparam int TAG_LSB = BANK_W + SET_W;
  localparam int HIT_CYCLES = 12;  // core request to first response beat
  localparam int P0_CYCLES = 3;  // core request to the bank P0 stage
  localparam int BANK_LATENCY = HIT_CYCLES - P0_CYCLES - 1;  // P0 to bank_rspd

  // OPCODES
  localparam logic [1:0] REQ_RS = 2'd0, REQ_RU = 2'd1, REQ_CU = 2'd2;
  localparam logic [2:0] RSP_DS = 3'd0, RSP_DU = 3'd1, RSP_UA = 3'd2, RSP_WBA = 3'd3;
  localparam logic [2:0] SRSP_I = 3'd0, SRSP_IDATA = 3'd2, SRSP_SDATA = 3'd3;
  localparam logic [2:0] SRSP_WB = 3'd4, SRSP_EVICT = 3'd5;

  // SRSP MESSAGE KINDS
  localparam int KIND_NORMAL = 0;  // writeback, evict or answer to a snoop seen at the port
  localparam int KIND_EARLY = 1;  // tag of a snoop that has not reached the port
  localparam int KIND_BLIND = 2;  // answer sent in the cycle its snoop is due at the port
  localparam int KIND_SECOND = 3;
  localparam int KIND_WRONG_INDEX = 4;
  localparam int KIND_NO_BANK = 5;

  // EARLY RESPONSE PLAN STATES
  localparam int AIM_OFF = 0, AIM_HOLD = 1, AIM_PLAN = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;
  always #5 clk = ~clk;

  int cycle;
  always @(posedge clk) cycle <= cycle + 1;

  // CORE PORTS
  logic [N-1:0] core_ready;
  logic [N-1:0] l2_ready;
  logic [N-1:0] req_valid;
  logic [N*2-1:0] req_opcode;
  logic [N*44-1:0] req_addr;
  logic [N*6-1:0] req_txn;
  logic [N-1:0] req_credit;
  logic [N-1:0] snp_valid;
  logic [N-1:0] snp_opcode;
  logic [N*38-1:0] snp_addr;
  logic [N*8-1:0] snp_stag;
  logic [N-1:0] snp_credit;
  logic [N-1:0] srsp_valid;
  logic [N*3-1:0] srsp_opcode;
  logic [N*38-1:0] srsp_addr;
  logic [N*8-1:0] srsp_stag;
  logic [N*6-1:0] srsp_txn;
  logic [N-1:0] srsp_last;
  logic [N*BEAT-1:0] srsp_data;
  logic [N-1:0] srsp_credit;
  logic [N-1:0] rsp_valid;
  logic [N*3-1:0] rsp_opcode;
  logic [N*2-1:0] rsp_status;
  logic [N*6-1:0] rsp_txn;
  logic [N*7-1:0] rsp_ctag;
  logic [N-1:0] rsp_half;
  logic [N-1:0] rsp_last;
  logic [N*BEAT-1:0] rsp_data;
  logic [N-1:0] rsp_credit;
  logic [N-1:0] ack_valid;
  logic [N*7-1:0] ack_ctag;
  logic [N-1:0] ack_credit;

  // ADAPTER TO CROSSBAR
  wire [N*BANKS-1:0] adp_req_valid;
  wire [N*BANKS*2-1:0] adp_req_head;
  wire [N*3-1:0] adp_req_alloc;
  wire [N*BANKS*2-1:0] adp_req_opcode;
  wire [N*BANKS*44-1:0] adp_req_addr;
  wire [N*BANKS*6-1:0] adp_req_txn;
  wire [N*BANKS*4-1:0] adp_req_amo_op;
  wire [N*BANKS-1:0] adp_req_amo_size;
  wire [N*BANKS*64-1:0] adp_req_amo_data;
  wire [N*BANKS-1:0] xbar_req_grant;
  wire [N*BANKS-1:0] xbar_rspd_valid;
  wire [N*BANKS-1:0] xbar_rspc_valid;
  wire [N*BANKS-1:0] adp_rsp_free;
  wire [N*BANKS-1:0] adp_wback_free;
  wire [N*BANKS-1:0] xbar_snp_valid;
  wire [N*BANKS-1:0] adp_snp_ready;
  wire [N-1:0] adp_srsp_valid;
  wire [N*2-1:0] adp_srsp_bank;
  wire [N*3-1:0] adp_srsp_opcode;
  wire [N*38-1:0] adp_srsp_addr;
  wire [N*8-1:0] adp_srsp_stag;
  wire [N*6-1:0] adp_srsp_txn;
  wire [N-1:0] adp_srsp_last;
  wire [N*BEAT-1:0] adp_srsp_data;
  wire [N-1:0] xbar_srsp_take;
  wire [N-1:0] adp_ack_valid;
  wire [N*7-1:0] adp_ack_ctag;

  // CROSSBAR TO BANKS
  logic [BANKS-1:0] bank_req_open;
  logic [BANKS*NSRC-1:0] bank_src_ok;
  wire [BANKS-1:0] xbar_req_valid;
  wire [BANKS*4-1:0] xbar_req_src;
  wire [BANKS*3-1:0] xbar_req_opcode;
  wire [BANKS*44-1:0] xbar_req_addr;
  wire [BANKS*6-1:0] xbar_req_txn;
  wire [BANKS*4-1:0] xbar_req_amo_op;
  wire [BANKS-1:0] xbar_req_amo_size;
  wire [BANKS*64-1:0] xbar_req_amo_data;
  logic [BANKS-1:0] bank_rspd_valid;
  logic [BANKS*4-1:0] bank_rspd_dest;
  logic [BANKS*3-1:0] bank_rspd_opcode;
  logic [BANKS*2-1:0] bank_rspd_status;
  logic [BANKS*6-1:0] bank_rspd_txn;
  logic [BANKS*7-1:0] bank_rspd_ctag;
  logic [BANKS-1:0] bank_rspd_half;
  logic [BANKS-1:0] bank_rspd_last;
  logic [BANKS*BEAT-1:0] bank_rspd_data;
  logic [BANKS-1:0] bank_rspc_valid;
  logic [BANKS*4-1:0] bank_rspc_dest;
  logic [BANKS*3-1:0] bank_rspc_opcode;
  logic [BANKS*2-1:0] bank_rspc_status;
  logic [BANKS*6-1:0] bank_rspc_txn;
  logic [BANKS*7-1:0] bank_rspc_ctag;
  wire [BANKS*NSRC-1:0] xbar_rsp_free;
  wire [BANKS*N-1:0] xbar_wback_free;
  logic [BANKS-1:0] bank_snp_valid;
  logic [BANKS*3-1:0] bank_snp_core;
  logic [BANKS-1:0] bank_snp_opcode;
  logic [BANKS*38-1:0] bank_snp_addr;
  logic [BANKS*8-1:0] bank_snp_stag;
  wire [BANKS*N-1:0] xbar_snp_ready;
  logic [BANKS*N-1:0] bank_srsp_ready;
  wire [BANKS-1:0] xbar_srsp_valid;
  wire [BANKS*3-1:0] xbar_srsp_core;
  wire [BANKS*3-1:0] xbar_srsp_opcode;
  wire [BANKS*38-1:0] xbar_srsp_addr;
  wire [BANKS*8-1:0] xbar_srsp_stag;
  wire [BANKS*6-1:0] xbar_srsp_txn;
  wire [BANKS-1:0] xbar_srsp_last;
  wire [BANKS*BEAT-1:0] xbar_srsp_data;
  wire [BANKS*N-1:0] xbar_ack_valid;
  wire [BANKS*N*5-1:0] xbar_ack_tracker;

  // DESIGN UNDER TEST
  for (genvar c = 0; c < N; c++) begin : g_core
    cl2_core_adapter #(
        .BANKS(BANKS),
        .SETS (SETS)
    ) u_adapter (
        .clk                 (clk),
        .rst_n               (rst_n),
        .ctl_init_done       (init_done),
        .core_link_core_ready(core_ready[c]),
        .core_link_l2_ready  (l2_ready[c]),
        .core_req_valid      (req_valid[c]),
        .core_req_opcode     (req_opcode[c*2+:2]),
        .core_req_addr       (req_addr[c*44+:44]),
        .core_req_txn        (req_txn[c*6+:6]),
        .core_req_amo_op     (4'd0),
        .core_req_amo_size   (1'b0),
        .core_req_amo_data   (64'd0),
        .core_req_credit     (req_credit[c]),
        .core_snp_valid      (snp_valid[c]),
        .core_snp_opcode     (snp_opcode[c]),
        .core_snp_addr       (snp_addr[c*38+:38]),
        .core_snp_stag       (snp_stag[c*8+:8]),
        .core_snp_credit     (snp_credit[c]),
        .core_srsp_valid     (srsp_valid[c]),
        .core_srsp_opcode    (srsp_opcode[c*3+:3]),
        .core_srsp_addr      (srsp_addr[c*38+:38]),
        .core_srsp_stag      (srsp_stag[c*8+:8]),
        .core_srsp_txn       (srsp_txn[c*6+:6]),
        .core_srsp_last      (srsp_last[c]),
        .core_srsp_data      (srsp_data[c*BEAT+:BEAT]),
        .core_srsp_credit    (srsp_credit[c]),
        .core_rsp_valid      (rsp_valid[c]),
        .core_rsp_opcode     (rsp_opcode[c*3+:3]),
        .core_rsp_status     (rsp_status[c*2+:2]),
        .core_rsp_txn        (rsp_txn[c*6+:6]),
        .core_rsp_ctag       (rsp_ctag[c*7+:7]),
        .core_rsp_half       (rsp_half[c]),
        .core_rsp_last       (rsp_last[c]),
        .core_rsp_data       (rsp_data[c*BEAT+:BEAT]),
        .core_rsp_credit     (rsp_credit[c]),
        .core_ack_valid      (ack_valid[c]),
        .core_ack_ctag       (ack_ctag[c*7+:7]),
        .core_ack_credit     (ack_credit[c]),
        .adp_req_valid       (adp_req_valid[c*BANKS+:BANKS]),
        .adp_req_head        (adp_req_head[c*BANKS*2+:BANKS*2]),
        .adp_req_alloc       (adp_req_alloc[c*3+:3]),
        .adp_req_opcode      (adp_req_opcode[c*BANKS*2+:BANKS*2]),
        .adp_req_addr        (adp_req_addr[c*BANKS*44+:BANKS*44]),
        .adp_req_txn         (adp_req_txn[c*BANKS*6+:BANKS*6]),
        .adp_req_amo_op      (adp_req_amo_op[c*BANKS*4+:BANKS*4]),
        .adp_req_amo_size    (adp_req_amo_size[c*BANKS+:BANKS]),
        .adp_req_amo_data    (adp_req_amo_data[c*BANKS*64+:BANKS*64]),
        .xbar_req_grant      (xbar_req_grant[c*BANKS+:BANKS]),
        .xbar_rspd_valid     (xbar_rspd_valid[c*BANKS+:BANKS]),
        .bank_rspd_opcode    (bank_rspd_opcode),
        .bank_rspd_status    (bank_rspd_status),
        .bank_rspd_txn       (bank_rspd_txn),
        .bank_rspd_ctag      (bank_rspd_ctag),
        .bank_rspd_half      (bank_rspd_half),
        .bank_rspd_last      (bank_rspd_last),
        .bank_rspd_data      (bank_rspd_data),
        .xbar_rspc_valid     (xbar_rspc_valid[c*BANKS+:BANKS]),
        .bank_rspc_opcode    (bank_rspc_opcode),
        .bank_rspc_status    (bank_rspc_status),
        .bank_rspc_txn       (bank_rspc_txn),
        .bank_rspc_ctag      (bank_rspc_ctag),
        .adp_rsp_free        (adp_rsp_free[c*BANKS+:BANKS]),
        .adp_wback_free      (adp_wback_free[c*BANKS+:BANKS]),
        .xbar_snp_valid      (xbar_snp_valid[c*BANKS+:BANKS]),
        .bank_snp_opcode     (bank_snp_opcode),
        .bank_snp_addr       (bank_snp_addr),
        .bank_snp_stag       (bank_snp_stag),
        .adp_snp_ready       (adp_snp_ready[c*BANKS+:BANKS]),
        .adp_srsp_valid      (adp_srsp_valid[c]),
        .adp_srsp_bank       (adp_srsp_bank[c*2+:2]),
        .adp_srsp_opcode     (adp_srsp_opcode[c*3+:3]),
        .adp_srsp_addr       (adp_srsp_addr[c*38+:38]),
        .adp_srsp_stag       (adp_srsp_stag[c*8+:8]),
        .adp_srsp_txn        (adp_srsp_txn[c*6+:6]),
        .adp_srsp_last       (adp_srsp_last[c]),
        .adp_srsp_data       (adp_srsp_data[c*BEAT+:BEAT]),
        .xbar_srsp_take      (xbar_srsp_take[c]),
        .adp_ack_valid       (adp_ack_valid[c]),
        .adp_ack_ctag        (adp_ack_ctag[c*7+:7])
    );
  end

  cl2_xbar #(
      .BANKS(BANKS)
  ) u_xbar (
      .clk              (clk),
      .rst_n            (rst_n),
      .adp_req_valid    (adp_req_valid),
      .adp_req_head     (adp_req_head),
      .adp_req_alloc    (adp_req_alloc),
      .adp_req_opcode   (adp_req_opcode),
      .adp_req_addr     (adp_req_addr),
      .adp_req_txn      (adp_req_txn),
      .adp_req_amo_op   (adp_req_amo_op),
      .adp_req_amo_size (adp_req_amo_size),
      .adp_req_amo_data (adp_req_amo_data),
      .iop_req_valid    ('0),
      .iop_req_opcode   ('0),
      .iop_req_addr     ('0),
      .iop_req_txn      ('0),
      .iop_req_wdata    ('0),
      .iop_req_wstrb    ('0),
      .xbar_req_grant   (xbar_req_grant),
      .pf_req_valid     ('0),
      .pf_req_opcode    ('0),
      .pf_req_addr      ('0),
      .pf_req_core      ('0),
      .xbar_pf_grant    (),
      .bank_req_open    (bank_req_open),
      .bank_src_ok      (bank_src_ok),
      .xbar_req_valid   (xbar_req_valid),
      .xbar_req_src     (xbar_req_src),
      .xbar_req_opcode  (xbar_req_opcode),
      .xbar_req_addr    (xbar_req_addr),
      .xbar_req_txn     (xbar_req_txn),
      .xbar_req_amo_op  (xbar_req_amo_op),
      .xbar_req_amo_size(xbar_req_amo_size),
      .xbar_req_amo_data(xbar_req_amo_data),
      .xbar_req_wdata   (),
      .xbar_req_wstrb   (),
      .bank_rspd_valid  (bank_rspd_valid),
      .bank_rspd_dest   (bank_rspd_dest),
      .xbar_rspd_valid  (xbar_rspd_valid),
      .bank_rspc_valid  (bank_rspc_valid),
      .bank_rspc_dest   (bank_rspc_dest),
      .xbar_rspc_valid  (xbar_rspc_valid),
      .adp_rsp_free     (adp_rsp_free),
      .adp_wback_free   (adp_wback_free),
      .iop_rsp_free     ('0),
      .xbar_rsp_free    (xbar_rsp_free),
      .xbar_wback_free  (xbar_wback_free),
      .bank_snp_valid   (bank_snp_valid),
      .bank_snp_core    (bank_snp_core),
      .adp_snp_ready    (adp_snp_ready),
      .xbar_snp_ready   (xbar_snp_ready),
      .xbar_snp_valid   (xbar_snp_valid),
      .adp_srsp_valid   (adp_srsp_valid),
      .adp_srsp_bank    (adp_srsp_bank),
      .adp_srsp_opcode  (adp_srsp_opcode),
      .adp_srsp_addr    (adp_srsp_addr),
      .adp_srsp_stag    (adp_srsp_stag),
      .adp_srsp_txn     (adp_srsp_txn),
      .adp_srsp_last    (adp_srsp_last),
      .adp_srsp_data    (adp_srsp_data),
      .xbar_srsp_take   (xbar_srsp_take),
      .bank_srsp_ready  (bank_srsp_ready),
      .xbar_srsp_valid  (xbar_srsp_valid),
      .xbar_srsp_core   (xbar_srsp_core),
      .xbar_srsp_opcode (xbar_srsp_opcode),
      .xbar_srsp_addr   (xbar_srsp_addr),
      .xbar_srsp_stag   (xbar_srsp_stag),
      .xbar_srsp_txn    (xbar_srsp_txn),
      .xbar_srsp_last   (xbar_srsp_last),
      .xbar_srsp_data   (xbar_srsp_data),
      .adp_ack_valid    (adp_ack_valid),
      .adp_ack_ctag     (adp_ack_ctag),
      .xbar_ack_valid   (xbar_ack_valid),
      .xbar_ack_tracker (xbar_ack_tracker)
  );

  // HELPERS
  // Bank hash written from the architecture description: the low line
  // address bits folded with the lowest tag bits.
  function automatic int home_bank(input logic [37:0] line);
    int b;
    b = 0;
    for (int i = 0; i < BANK_W; i++) b |= int'(line[i] ^ line[TAG_LSB+i]) << i;
    return b;
  endfunction

  function automatic logic [BEAT-1:0] line_data(input logic [37:0] line, input logic half,
                                                input int salt);
    logic [BEAT-1:0] d;
    for (int w = 0; w < BEAT / 32; w++) d[w*32+:32] = {line[25:0], half, w[4:0]} ^ salt;
    return d;
  endfunction

  function automatic logic [37:0] random_line();
    return {$urandom_range(255), $urandom(), $urandom_range(63)};
  endfunction

  function automatic logic [37:0] line_for_bank(input int bank);
    logic [37:0] line;
    line = random_line();
    for (int i = 0; i < BANK_W; i++) line[i] = bank[i] ^ line[TAG_LSB+i];
    return line;
  endfunction

  int errors;
  bit passed;

  task automatic fail(input string text);
    $display("TEST FAILED: %s (cycle %0d)", text, cycle);
    errors++;
    $fatal(1, "port check failed");
  endtask

  // TEST CONTROLS
  int requests_target;
  int snoop_pct;
  int writeback_pct;
  int open_mode;  // 0 every other cycle, 1 random
  int ok_pct;
  int rsp_credit_init;
  string flood;  // srsp or snoop, empty for mixed traffic
  int flood_target;  // bank of an SRSP flood, core of a snoop flood
  int flood_messages;
  int slot_hold;  // extra cycles a bank writeback slot stays busy
  int snp_credit_pct;
  int early_pct;  // chance of a non-compliant snoop response where one fits

  // CORE MODEL STATE
  typedef struct {
    logic [37:0] line;
    logic [1:0]  opcode;
    int          sent;
    int          bank;
  } request_t;
  typedef struct {
    logic [2:0]  opcode;
    logic [37:0] line;
    logic [7:0]  stag;
    logic [5:0]  txn;
    int          bank;
    int          kind;
    int          due;     // send cycle of an injected message
  } srsp_t;
  typedef struct {
    logic [7:0] stag;
    int         sent;
    int         ahead;  // kept messages the core sent before it
  } early_t;

  request_t outstanding[N][64];
  bit txn_busy[N][64];
  int core_req_credits[N];
  int core_srsp_credits[N];
  int core_ack_credits[N];
  int rsp_credit_owed[N];
  int snp_credit_owed[N];
  int requests_sent[N];
  int responses_done[N];
  int wb_outstanding[N];
  srsp_t srsp_pending[N][$];  // waiting for a credit
  srsp_t srsp_sent[N][$];  // kept by the port, not yet seen at a bank
  srsp_t srsp_current[N];  // message whose second beat is due
  srsp_t injected[N][$];  // non-compliant messages, each held to its due cycle
  logic [6:0] ack_pending[N][$];
  int srsp_beat[N];
  int rsp_beats[N];
  int hit_latency_min;
  int hit_latency_max;
  int hit_latency_count;
  int total_requests;
  int total_responses;
  int total_snoops;
  int total_srsp;
  int total_acks;

  // CORE PORT MODEL
  bit port_open[N][256];  // tag sent on SNP and not yet answered
  int snoop_seen[N][256];  // cycle the tag last reached the port
  early_t early_sent[N][$];  // dropped responses whose snoop is still on its way
  int kept_sent[N];
  int kept_taken[N];  // kept messages whose last beat left the FIFO
  int aim_state[N];
  logic [7:0] aim_tag[N];
  int aim_credit_cycle[N];
  int early_one;
  int early_several;
  int early_queued;
  int blind_answers;
  int arrival_answers;
  int second_answers;
  int wrong_index_sent;
  int no_bank_sent;
  int injected_withdrawn;

  // BANK MODEL STATE
  typedef struct {
    bit          valid;
    int          dest;
    logic [2:0]  opcode;
    logic [5:0]  txn;
    logic [6:0]  ctag;
    logic [37:0] line;
    logic        half;
  } beat_t;
  int bank_credit[BANKS][N];
  int wback_credit[BANKS][N];
  bit tracker_busy[BANKS][32];
  int tracker_core[BANKS][32];
  beat_t data_plan[BANKS][int];  // cycle -> beat
  beat_t ctrl_plan[BANKS][int];  // cycle -> UpgradeAck
  beat_t ctrl_queue[BANKS][$];  // WbAck waiting for a WbAck slot
  bit snoop_busy[BANKS][64];
  int snoop_core[BANKS][64];
  logic [37:0] snoop_line[BANKS][64];
  int snoop_to_core[BANKS][N];  // index outstanding to each core, -1 when none
  bit snoop_at_port[BANKS][64];
  int snoop_handoff[BANKS][64];  // cycle the adapter took the snoop
  int srsp_slot_busy[BANKS][N];
  int srsp_beat_seen[BANKS];
  logic [2:0] pending_snoop_core[BANKS];
  bit pending_snoop[BANKS];
  int pending_snoop_idx[BANKS];

  // FAIRNESS STATE
  bit srsp_waiting[N];
  int srsp_overtaken[N][N];  // messages of core d taken while core c waits
  int srsp_wait_messages[N];
  int srsp_served[N];
  int srsp_wait_max;
  int snoop_wait_start[BANKS];  // cycle the snoop entered its slot, -1 when none
  int snoop_overtaken[BANKS][BANKS];
  int snoop_served[BANKS];
  int snoop_wait_max;
  int snoop_wait_cycles_max;
  int flood_sent;

  // CORE PORT RULE
  // A snoop response is kept only if its tag names a snoop sent on SNP in
  // the same cycle or earlier and not yet answered. Anything else with a
  // snoop response opcode, or routed by its tag to a bank that is not
  // built, is dropped whole and never reaches a bank.
  function automatic bit port_keeps(input int c, input srsp_t s);
    if (s.opcode == SRSP_WB || s.opcode == SRSP_EVICT) return 1;
    if (int'(s.stag[7:6]) >= BANKS) return 0;
    return port_open[c][s.stag];
  endfunction

  function automatic int snoops_on_way(input int c);
    int count;
    count = 0;
    for (int b = 0; b < BANKS; b++)
    if (snoop_to_core[b][c] >= 0 && !snoop_at_port[b][snoop_to_core[b][c]]) count++;
    return count;
  endfunction

  // Snoops stop with the requests, so that the traffic drains.
  function automatic bit snoops_wanted();
    if (flood == "snoop") return flood_sent < flood_messages;
    for (int c = 0; c < N; c++) if (responses_done[c] < requests_target) return 1;
    return 0;
  endfunction

  // The bank's snoop engine keeps one snoop per core outstanding from its
  // send until the core's response reaches the bank.
  function automatic int snoop_target(input int b);
    int free[$];
    for (int c = 0; c < N; c++) begin
      if (snoop_to_core[b][c] >= 0) continue;
      if (flood == "snoop" && c != flood_target) continue;
      // the aimed snoop stays the only one on its way
      if (aim_state[c] != AIM_OFF && snoops_on_way(c) != 0) continue;
      free.push_back(c);
    end
    if (free.size() == 0) return -1;
    return free[$urandom_range(free.size()-1)];
  endfunction

  task automatic snoop_at_core(input int c, input logic [7:0] stag);
    int bank;
    int index;
    bank  = stag[7:6];
    index = stag[5:0];
    if (bank >= BANKS)
      fail($sformatf("core %0d got snoop tag %h of a bank that is not built", c, stag));
    if (snoop_to_core[bank][c] != index || snoop_at_port[bank][index])
      fail($sformatf("core %0d got snoop tag %h that bank %0d has not sent to it", c, stag, bank));
    snoop_at_port[bank][index] = 1;
    port_open[c][stag] = 1;
    snoop_seen[c][stag] = cycle;

    // dropped responses that were sent ahead of this snoop
    for (int i = early_sent[c].size() - 1; i >= 0; i--) begin
      if (early_sent[c][i].stag == stag) begin
        if (cycle - early_sent[c][i].sent == 1) early_one++;
        else early_several++;
        if (kept_taken[c] < early_sent[c][i].ahead) early_queued++;
        early_sent[c].delete(i);
      end
    end
    if (aim_state[c] == AIM_PLAN && aim_tag[c] == stag) aim_state[c] = AIM_OFF;
  endtask

  // First injected message that is due. One that was meant to be dropped
  // but whose tag is now open at the port is withdrawn, so that the core's
  // own answer is the one that closes the snoop.
  function automatic bit next_injected(input int c, output srsp_t s);
    int i;
    i = 0;
    while (i < injected[c].size()) begin
      if (injected[c][i].due > cycle) begin
        i++;
        continue;
      end
      s = injected[c][i];
      injected[c].delete(i);
      if (s.kind == KIND_NORMAL || s.kind == KIND_BLIND || !port_open[c][s.stag]) return 1;
      injected_withdrawn++;
    end
    return 0;
  endfunction

  task automatic srsp_send(input int c, input srsp_t s);
    bit two_beat;
    bit keep;
    two_beat = s.opcode == SRSP_IDATA || s.opcode == SRSP_SDATA || s.opcode == SRSP_WB;
    keep = port_keeps(c, s);
    srsp_valid[c] = 1'b1;
    srsp_opcode[c*3+:3] = s.opcode;
    srsp_addr[c*38+:38] = s.line;
    srsp_stag[c*8+:8] = s.stag;
    srsp_txn[c*6+:6] = s.txn;
    srsp_last[c] = !two_beat;
    srsp_data[c*BEAT+:BEAT] = line_data(s.line, 1'b0, c + 1);
    srsp_current[c] = s;
    core_srsp_credits[c]--;
    srsp_beat[c] = two_beat ? 1 : 0;
    if (keep) begin
      srsp_sent[c].push_back(s);
      kept_sent[c]++;
    end
    if (s.opcode == SRSP_WB || s.opcode == SRSP_EVICT) return;

    // snoop responses
    if (keep) begin
      port_open[c][s.stag] = 0;
      if (s.kind == KIND_BLIND) begin
        if (cycle == snoop_seen[c][s.stag]) blind_answers++;
        for (int i = 0; i < srsp_pending[c].size(); i++) begin
          if (srsp_pending[c][i].kind == KIND_NORMAL && srsp_pending[c][i].opcode < SRSP_WB
              && srsp_pending[c][i].stag == s.stag) begin
            srsp_pending[c].delete(i);
            break;
          end
        end
      end else if (s.kind != KIND_NORMAL) begin
        fail($sformatf("core %0d injected response %h answers a snoop", c, s.stag));
      end else if (cycle == snoop_seen[c][s.stag]) begin
        arrival_answers++;
      end
      if ($urandom_range(99) < early_pct) begin
        srsp_t second;
        second = s;
        second.kind = KIND_SECOND;
        second.opcode = 3'($urandom_range(3));
        second.due = cycle + 1 + $urandom_range(5);
        injected[c].push_back(second);
      end
      return;
    end
    case (s.kind)
      KIND_NORMAL:
      fail($sformatf("core %0d answer to snoop %h is not kept by the port", c, s.stag));
      KIND_EARLY, KIND_BLIND: early_sent[c].push_back('{s.stag, cycle, kept_sent[c]});
      KIND_SECOND: second_answers++;
      KIND_WRONG_INDEX: wrong_index_sent++;
      default: no_bank_sent++;
    endcase
  endtask

  // EARLY RESPONSE PLAN
  // The core holds its SNP credit until exactly one snoop is on its way to
  // it, then returns the credit in a cycle chosen so that the snoop reaches
  // the port a planned distance after the early response. The adapter
  // registers the credit, counts it a cycle later and registers the snoop,
  // so a credit returned in cycle r brings the snoop to the port in r+3.
  // When the early response is to wait behind a WriteBack or Evict, the
  // bank's writeback slot for the core is kept busy until after the snoop.
  task automatic aim_step(input int c);
    int bank;
    int index;
    int distance;
    int lead;
    int send_cycle;
    int credit_cycle;
    int wait_bank;
    bit handed;
    bit queued;
    srsp_t early;

    if (aim_state[c] == AIM_OFF) begin
      if (snp_credit_owed[c] > 0 && $urandom_range(99) < early_pct) aim_state[c] = AIM_HOLD;
      return;
    end
    if (aim_state[c] == AIM_PLAN) return;
    if (snoops_on_way(c) != 1) return;
    if (snp_credit_owed[c] == 0 || srsp_beat[c] != 0 || core_srsp_credits[c] == 0
        || injected[c].size() != 0)
      return;
    bank = 0;
    for (int b = 0; b < BANKS; b++)
      if (snoop_to_core[b][c] >= 0 && !snoop_at_port[b][snoop_to_core[b][c]]) bank = b;
    index = snoop_to_core[bank][c];
    handed = !(pending_snoop[bank] && pending_snoop_idx[bank] == index)
        && snoop_handoff[bank][index] < cycle;
    queued = core_srsp_credits[c] == 2 && srsp_sent[c].size() == 0 && wb_outstanding[c] < 2
        && $urandom_range(2) == 0;

    // distance from the early response to the snoop, 0 for a blind answer
    lead = 0;
    if (!handed) begin
      if ($urandom_range(3) != 0) return;
      queued   = 0;
      distance = $urandom_range(8, 5);
    end else if (queued) begin
      srsp_t writeback;
      writeback.opcode = ($urandom_range(1)) ? SRSP_WB : SRSP_EVICT;
      wait_bank = $urandom_range(BANKS - 1);
      writeback.line = line_for_bank(wait_bank);
      writeback.stag = 8'd0;
      writeback.txn = 6'($urandom());
      writeback.bank = wait_bank;
      writeback.kind = KIND_NORMAL;
      writeback.due = cycle;
      injected[c].push_back(writeback);
      wb_outstanding[c]++;
      lead = (writeback.opcode == SRSP_WB) ? 2 : 1;
      distance = $urandom_range(6, 3 - lead);
    end else begin
      distance = $urandom_range(4);
      if (distance == 2) distance = 1;
      else if (distance > 2) distance = $urandom_range(8, 2);
    end
    if (distance + lead >= 3) begin
      send_cycle   = cycle + lead;
      credit_cycle = send_cycle + distance - 3;
    end else begin
      credit_cycle = cycle;
      send_cycle   = cycle + 3 - distance;
    end
    if (queued) begin
      int hold;
      hold = credit_cycle + 3 - cycle + 3 + $urandom_range(4);
      if (srsp_slot_busy[wait_bank][c] < hold) srsp_slot_busy[wait_bank][c] = hold;
    end

    early.stag = {2'(bank), 6'(index)};
    early.line = snoop_line[bank][index];
    early.txn  = 6'd0;
    early.bank = bank;
    early.due  = send_cycle;
    if (distance == 0) begin
      early.kind   = KIND_BLIND;
      early.opcode = ($urandom_range(1)) ? SRSP_IDATA : SRSP_I;
    end else begin
      early.kind   = KIND_EARLY;
      early.opcode = 3'($urandom_range(3));
    end
    injected[c].push_back(early);
    aim_state[c] = AIM_PLAN;
    aim_tag[c] = early.stag;
    aim_credit_cycle[c] = credit_cycle;
  endtask

  // CORE SIDE
  task automatic core_step(input int c);
    // credits returned by the L2 at the last edge
    if (req_credit[c]) core_req_credits[c]++;
    if (srsp_credit[c]) core_srsp_credits[c]++;
    if (ack_credit[c]) core_ack_credits[c]++;
    if (core_req_credits[c] > 3 || core_srsp_credits[c] > 2 || core_ack_credits[c] > 4)
      fail($sformatf("core %0d holds too many credits", c));

    // responses
    if (rsp_valid[c]) begin
      logic [5:0] txn;
      txn = rsp_txn[c*6+:6];
      if (rsp_opcode[c*3+:3] == RSP_WBA) begin
        if (wb_outstanding[c] == 0) fail($sformatf("core %0d unexpected WbAck", c));
        wb_outstanding[c]--;
        rsp_credit_owed[c]++;
      end else begin
        request_t r;
        if (!txn_busy[c][txn]) fail($sformatf("core %0d response to idle txn %0d", c, txn));
        r = outstanding[c][txn];
        if (rsp_beats[c] == 0) begin
          int latency;
          latency = cycle - r.sent;
          if (latency < hit_latency_min) hit_latency_min = latency;
          if (latency > hit_latency_max) hit_latency_max = latency;
          hit_latency_count++;
          if (latency < HIT_CYCLES)
            fail($sformatf("core %0d response after %0d cycles", c, latency));
          if (r.opcode == REQ_CU) begin
            if (rsp_opcode[c*3+:3] != RSP_UA || !rsp_last[c]) fail("bad UpgradeAck");
          end else begin
            if (rsp_half[c] != 1'b0 || rsp_last[c]) fail("bad first data beat");
          end
        end else if (rsp_half[c] != 1'b1 || !rsp_last[c]) begin
          fail("bad second data beat");
        end
        if (r.opcode != REQ_CU && rsp_data[c*BEAT+:BEAT] != line_data(r.line, rsp_half[c], 0))
          fail($sformatf("core %0d wrong data for txn %0d", c, txn));
        if (rsp_ctag[c*7+5+:2] != r.bank[1:0]) fail("completion tag names the wrong bank");
        rsp_beats[c]++;
        if (rsp_last[c]) begin
          rsp_beats[c] = 0;
          txn_busy[c][txn] = 0;
          responses_done[c]++;
          total_responses++;
          rsp_credit_owed[c]++;
          ack_pending[c].push_back(rsp_ctag[c*7+:7]);
        end
      end
    end

    // snoops answered in order, half of them with data
    if (snp_valid[c]) begin
      srsp_t s;
      s.opcode = ($urandom_range(1)) ? SRSP_IDATA : SRSP_I;
      s.line = snp_addr[c*38+:38];
      s.stag = snp_stag[c*8+:8];
      s.txn = 6'd0;
      s.bank = snp_stag[c*8+6+:2];
      s.kind = KIND_NORMAL;
      snoop_at_core(c, s.stag);
      srsp_pending[c].push_back(s);
      if (early_pct > 0 && $urandom_range(99) < early_pct) begin
        srsp_t wrong;
        wrong = s;
        wrong.opcode = 3'($urandom_range(3));
        wrong.due = cycle;
        if (BANKS < 4 && $urandom_range(1)) begin
          wrong.kind = KIND_NO_BANK;
          wrong.stag[7:6] = 2'($urandom_range(3, BANKS));
        end else if (BANKS > 1 && $urandom_range(1)) begin
          // the index of this snoop under another bank
          wrong.kind = KIND_WRONG_INDEX;
          wrong.stag[7:6] = 2'((s.bank + $urandom_range(BANKS - 1, 1)) % BANKS);
        end else begin
          wrong.kind = KIND_WRONG_INDEX;
          wrong.stag[5:0] = s.stag[5:0] ^ 6'($urandom_range(63, 1));
        end
        wrong.bank = wrong.stag[7:6];
        injected[c].push_back(wrong);
      end
      snp_credit_owed[c]++;
      if (flood == "snoop") snoop_arrival(c, s.bank);
    end
    if (early_pct > 0) aim_step(c);

    // credit returns toward the L2
    rsp_credit[c] = 1'b0;
    if (rsp_credit_owed[c] > 0) begin
      rsp_credit[c] = 1'b1;
      rsp_credit_owed[c]--;
    end
    snp_credit[c] = 1'b0;
    if (snp_credit_owed[c] > 0) begin
      bit give;
      case (aim_state[c])
        AIM_HOLD: give = snoops_on_way(c) > 1;
        AIM_PLAN: give = cycle >= aim_credit_cycle[c];
        default:  give = snp_credit_pct >= 100 || $urandom_range(99) < snp_credit_pct;
      endcase
      if (give) begin
        snp_credit[c] = 1'b1;
        snp_credit_owed[c]--;
      end
    end

    // CompAck
    ack_valid[c] = 1'b0;
    if (ack_pending[c].size() != 0 && core_ack_credits[c] > 0) begin
      ack_valid[c] = 1'b1;
      ack_ctag[c*7+:7] = ack_pending[c].pop_front();
      core_ack_credits[c]--;
    end

    // snoop responses and writebacks
    srsp_valid[c] = 1'b0;
    if (srsp_beat[c] == 1) begin
      srsp_valid[c] = 1'b1;
      srsp_last[c] = 1'b1;
      srsp_data[c*BEAT+:BEAT] = line_data(srsp_current[c].line, 1'b1, c + 1);
      srsp_beat[c] = 0;
    end else begin
      if (flood == "srsp" && srsp_pending[c].size() == 0 && flood_sent < flood_messages) begin
        srsp_t s;
        s.opcode = ($urandom_range(1)) ? SRSP_WB : SRSP_EVICT;
        s.line = line_for_bank(flood_target);
        s.stag = 8'd0;
        s.txn = 6'($urandom());
        s.bank = flood_target;
        s.kind = KIND_NORMAL;
        srsp_pending[c].push_back(s);
        wb_outstanding[c]++;
        flood_sent++;
      end
      if (srsp_pending[c].size() == 0 && wb_outstanding[c] < 2 && $urandom_range(
              999
          ) < writeback_pct && requests_sent[c] < requests_target) begin
        srsp_t s;
        s.opcode = ($urandom_range(1)) ? SRSP_WB : SRSP_EVICT;
        s.line = random_line();
        s.stag = 8'd0;
        s.txn = 6'($urandom());
        s.bank = home_bank(s.line);
        s.kind = KIND_NORMAL;
        srsp_pending[c].push_back(s);
        wb_outstanding[c]++;
      end
      if (core_srsp_credits[c] > 0) begin
        srsp_t s;
        bit found;
        found = next_injected(c, s);
        // a planned early response keeps its credit and its cycle
        if (!found && !(aim_state[c] == AIM_PLAN && injected[c].size() != 0)
            && srsp_pending[c].size() != 0) begin
          s = srsp_pending[c].pop_front();
          found = 1;
        end
        if (found) srsp_send(c, s);
      end
    end

    // new requests
    req_valid[c] = 1'b0;
    if (core_req_credits[c] > 0 && requests_sent[c] < requests_target && $urandom_range(
            99
        ) < 40) begin
      int txn;
      request_t r;
      txn = $urandom_range(63);
      if (!txn_busy[c][txn]) begin
        r.line = random_line();
        r.opcode = 2'($urandom_range(2));
        r.sent = cycle;
        r.bank = home_bank(r.line);
        outstanding[c][txn] = r;
        txn_busy[c][txn] = 1;
        req_valid[c] = 1'b1;
        req_opcode[c*2+:2] = r.opcode;
        req_addr[c*44+:44] = {r.line, 6'($urandom_range(63))};
        req_txn[c*6+:6] = 6'(txn);
        core_req_credits[c]--;
        requests_sent[c]++;
        total_requests++;
      end
    end
  endtask

  // BANK SIDE
  task automatic bank_step(input int b);
    // request in P0
    if (xbar_req_valid[b]) begin
      int src;
      logic [5:0] txn;
      request_t r;
      int trk;
      beat_t beat;
      src = xbar_req_src[b*4+:4];
      txn = xbar_req_txn[b*6+:6];
      if (src >= N) fail("grant to a source that is not built");
      r = outstanding[src][txn];
      if (!txn_busy[src][txn] || r.line != xbar_req_addr[b*44+6+:38]
          || r.opcode != xbar_req_opcode[b*3+:2] || xbar_req_opcode[b*3+2])
        fail($sformatf("bank %0d got a request that core %0d did not send", b, src));
      if (r.bank != b) fail($sformatf("request for bank %0d reached bank %0d", r.bank, b));
      if (cycle - r.sent < P0_CYCLES) fail("request reached P0 too early");
      if (bank_credit[b][src] == 0) fail("request granted without a response slot");
      bank_credit[b][src]--;
      trk = -1;
      for (int t = 0; t < 32; t++) if (!tracker_busy[b][t] && trk < 0) trk = t;
      if (trk < 0) fail("tracker table full");
      tracker_busy[b][trk] = 1;
      tracker_core[b][trk] = src;
      beat.valid = 1;
      beat.dest = src;
      beat.txn = txn;
      beat.ctag = {2'(b), 5'(trk)};
      beat.line = r.line;
      if (r.opcode == REQ_CU) begin
        beat.opcode = RSP_UA;
        ctrl_plan[b][cycle+BANK_LATENCY] = beat;
      end else begin
        beat.opcode = (r.opcode == REQ_RU) ? RSP_DU : RSP_DS;
        beat.half = 1'b0;
        data_plan[b][cycle+BANK_LATENCY] = beat;
        beat.half = 1'b1;
        data_plan[b][cycle+BANK_LATENCY+1] = beat;
      end
    end

    // response slots freed by the adapters
    for (int c = 0; c < N; c++) begin
      if (xbar_rsp_free[b*NSRC+c]) bank_credit[b][c]++;
      if (bank_credit[b][c] > RSP_SLOTS) fail("more response slots returned than exist");
      if (xbar_wback_free[b*N+c]) wback_credit[b][c]++;
      if (wback_credit[b][c] > 2) fail("more than two WbAck slots returned");
    end

    // CompAck
    for (int c = 0; c < N; c++) begin
      if (xbar_ack_valid[b*N+c]) begin
        int t;
        t = xbar_ack_tracker[(b*N+c)*5+:5];
        if (!tracker_busy[b][t] || tracker_core[b][t] != c)
          fail($sformatf("bank %0d CompAck from core %0d for tracker %0d", b, c, t));
        tracker_busy[b][t] = 0;
        total_acks++;
      end
    end

    // snoop responses and writebacks, in the order each core sent them
    if (xbar_srsp_valid[b]) begin
      int c;
      srsp_t s;
      c = xbar_srsp_core[b*3+:3];
      if (srsp_sent[c].size() == 0) fail("SRSP beat that no core sent");
      s = srsp_sent[c][0];
      if (s.bank != b) fail($sformatf("SRSP for bank %0d reached bank %0d", s.bank, b));
      if (srsp_beat_seen[b] == 0) srsp_slot_busy[b][c] = $urandom_range(slot_hold) + 2;
      if (xbar_srsp_opcode[b*3+:3] != s.opcode || xbar_srsp_addr[b*38+:38] != s.line
          || xbar_srsp_stag[b*8+:8] != s.stag)
        fail($sformatf("bank %0d SRSP from core %0d out of order", b, c));
      if (xbar_srsp_data[b*BEAT+:BEAT] != line_data(
              s.line, 1'(srsp_beat_seen[b]), c + 1
          ) && (s.opcode == SRSP_IDATA || s.opcode == SRSP_SDATA || s.opcode == SRSP_WB))
        fail($sformatf(
             "SRSP data corrupted, core %0d bank %0d beat %0d opcode %0d got %h",
             c,
             b,
             srsp_beat_seen[b],
             s.opcode,
             xbar_srsp_data[b*BEAT+:32]
             ));
      srsp_beat_seen[b]++;
      if (xbar_srsp_last[b]) begin
        srsp_beat_seen[b] = 0;
        void'(srsp_sent[c].pop_front());
        total_srsp++;
        if (s.opcode == SRSP_WB || s.opcode == SRSP_EVICT) begin
          beat_t ack;
          ack.valid = 1;
          ack.dest = c;
          ack.opcode = RSP_WBA;
          ack.txn = s.txn;
          ack.ctag = 7'd0;
          ctrl_queue[b].push_back(ack);
        end else begin
          logic [7:0] stag;
          int idx;
          stag = xbar_srsp_stag[b*8+:8];
          idx  = stag[5:0];
          if (int'(stag[7:6]) != b || snoop_to_core[b][c] != idx)
            fail($sformatf(
                 "bank %0d got snoop response %h from core %0d, its snoop outstanding to the core is %0d",
                 b,
                 stag,
                 c,
                 snoop_to_core[b][c]
                 ));
          if (!snoop_busy[b][idx] || snoop_core[b][idx] != c || snoop_line[b][idx] != s.line)
            fail("snoop response matches no snoop");
          snoop_busy[b][idx]  = 0;
          snoop_to_core[b][c] = -1;
        end
      end
    end

    // snoop offer held until the adapter slot is free
    if (!pending_snoop[b] && $urandom_range(999) < snoop_pct && snoops_wanted()) begin
      int idx;
      int target;
      idx = $urandom_range(63);
      target = snoop_target(b);
      if (!snoop_busy[b][idx] && target >= 0) begin
        logic [37:0] line;
        line = random_line();
        snoop_busy[b][idx] = 1;
        snoop_core[b][idx] = target;
        snoop_to_core[b][target] = idx;
        snoop_at_port[b][idx] = 0;
        if (flood == "snoop") flood_sent++;
        snoop_line[b][idx] = line;
        pending_snoop[b] = 1;
        pending_snoop_core[b] = 3'(snoop_core[b][idx]);
        pending_snoop_idx[b] = idx;
      end
    end
    bank_snp_valid[b] = pending_snoop[b];
    bank_snp_core[b*3+:3] = pending_snoop_core[b];
    bank_snp_opcode[b] = 1'b1;
    bank_snp_addr[b*38+:38] = snoop_line[b][pending_snoop_idx[b]];
    bank_snp_stag[b*8+:8] = {2'(b), 6'(pending_snoop_idx[b])};
    if (pending_snoop[b] && xbar_snp_ready[b*N+pending_snoop_core[b]]) begin
      pending_snoop[b] = 0;
      snoop_handoff[b][pending_snoop_idx[b]] = cycle;
      total_snoops++;
      if (flood == "snoop") begin
        snoop_wait_start[b] = cycle;
        for (int j = 0; j < BANKS; j++) snoop_overtaken[b][j] = 0;
      end
    end

    // data port, beats planned at P0
    bank_rspd_valid[b] = 1'b0;
    if (data_plan[b].exists(cycle)) begin
      beat_t beat;
      beat = data_plan[b][cycle];
      data_plan[b].delete(cycle);
      bank_rspd_valid[b] = 1'b1;
      bank_rspd_dest[b*4+:4] = 4'(beat.dest);
      bank_rspd_opcode[b*3+:3] = beat.opcode;
      bank_rspd_status[b*2+:2] = 2'd0;
      bank_rspd_txn[b*6+:6] = beat.txn;
      bank_rspd_ctag[b*7+:7] = beat.ctag;
      bank_rspd_half[b] = beat.half;
      bank_rspd_last[b] = beat.half;
      bank_rspd_data[b*BEAT+:BEAT] = line_data(beat.line, beat.half, 0);
    end

    // control port, WbAck needs a WbAck slot
    bank_rspc_valid[b] = 1'b0;
    if (ctrl_plan[b].exists(cycle) || ctrl_queue[b].size() != 0) begin
      beat_t beat;
      bit planned;
      planned = ctrl_plan[b].exists(cycle);
      beat = planned ? ctrl_plan[b][cycle] : ctrl_queue[b][0];
      if (planned || wback_credit[b][beat.dest] > 0) begin
        if (planned) ctrl_plan[b].delete(cycle);
        else begin
          void'(ctrl_queue[b].pop_front());
          wback_credit[b][beat.dest]--;
        end
        bank_rspc_valid[b] = 1'b1;
        bank_rspc_dest[b*4+:4] = 4'(beat.dest);
        bank_rspc_opcode[b*3+:3] = beat.opcode;
        bank_rspc_status[b*2+:2] = 2'd0;
        bank_rspc_txn[b*6+:6] = beat.txn;
        bank_rspc_ctag[b*7+:7] = beat.ctag;
      end
    end

    // eligibility and request slots for the next cycle
    for (int s = 0; s < NSRC; s++) begin
      bank_src_ok[b*NSRC+s] = (s < N) && bank_credit[b][s] > 0 && ($urandom_range(99) < ok_pct);
    end
    // Read windows are never in consecutive cycles, as in the bank.
    case (open_mode)
      0: bank_req_open[b] = (cycle % 2) == (b % 2);
      default: bank_req_open[b] = !bank_req_open[b] && $urandom_range(1);
    endcase
  endtask

  // The SRSP grant depends on the slot ready levels within the cycle, so
  // they are driven before the crossbar outputs are observed.
  task automatic bank_drive_ready(input int b);
    for (int c = 0; c < N; c++) begin
      if (srsp_slot_busy[b][c] > 0) srsp_slot_busy[b][c]--;
      bank_srsp_ready[b*N+c] = srsp_slot_busy[b][c] == 0;
    end
  endtask

  // SRSP FAIRNESS
  // A core counts as waiting while its FIFO head is offered to the bank, the
  // bank's writeback slot for it is free and no message of the core is on
  // its way to that slot. It must be taken before any other core is taken
  // twice. The crossbar decides on the offers of one cycle and shows the
  // take in the next, so each take is judged against the offers before it.
  bit srsp_offer_q[N];
  bit srsp_inflight[N];
  bit srsp_take_open[N];

  task automatic srsp_fairness(input int b);
    int winner;
    winner = -1;
    for (int c = 0; c < N; c++) begin
      bit first;
      first = xbar_srsp_take[c] && !srsp_take_open[c];
      srsp_take_open[c] = xbar_srsp_take[c] && !adp_srsp_last[c];
      if (first && adp_srsp_bank[c*2+:2] == 2'(b)) begin
        winner = c;
        srsp_inflight[c] = 1;
      end
      if (!bank_srsp_ready[b*N+c]) srsp_inflight[c] = 0;
    end
    for (int c = 0; c < N; c++) begin
      if (c == winner) begin
        if (!srsp_offer_q[c]) fail($sformatf("bank %0d took core %0d without an offer", b, c));
        srsp_served[c]++;
        if (srsp_waiting[c] && srsp_wait_messages[c] > srsp_wait_max)
          srsp_wait_max = srsp_wait_messages[c];
        srsp_waiting[c] = 0;
      end else if (!srsp_offer_q[c]) begin
        srsp_waiting[c] = 0;
      end else begin
        if (!srsp_waiting[c]) begin
          srsp_waiting[c] = 1;
          srsp_wait_messages[c] = 0;
          for (int d = 0; d < N; d++) srsp_overtaken[c][d] = 0;
        end
        if (winner >= 0) begin
          srsp_overtaken[c][winner]++;
          srsp_wait_messages[c]++;
          if (srsp_overtaken[c][winner] > 1)
            fail($sformatf("bank %0d took core %0d twice while core %0d waited", b, winner, c));
        end
      end
    end
    for (int c = 0; c < N; c++)
      srsp_offer_q[c] = adp_srsp_valid[c] && adp_srsp_bank[c*2+:2] == 2'(b)
          && bank_srsp_ready[b*N+c] && !srsp_inflight[c] && !xbar_srsp_take[c];
  endtask

  // SNOOP FAIRNESS
  // A snoop that entered its slot in cycle t can first be picked in t+1 and
  // reach the core in t+2, so only arrivals from then on count against it.
  task automatic snoop_arrival(input int c, input int bank);
    int overtaken;
    if (snoop_wait_start[bank] < 0)
      fail($sformatf("core %0d got a snoop bank %0d did not send", c, bank));
    for (int b = 0; b < BANKS; b++) begin
      if (b != bank && snoop_wait_start[b] >= 0 && cycle >= snoop_wait_start[b] + 2) begin
        snoop_overtaken[b][bank]++;
        if (snoop_overtaken[b][bank] > 1)
          fail($sformatf("core %0d got two snoops of bank %0d while bank %0d waited", c, bank, b));
      end
    end
    overtaken = 0;
    for (int b = 0; b < BANKS; b++) overtaken += snoop_overtaken[bank][b];
    if (overtaken > snoop_wait_max) snoop_wait_max = overtaken;
    if (cycle - snoop_wait_start[bank] > snoop_wait_cycles_max)
      snoop_wait_cycles_max = cycle - snoop_wait_start[bank];
    snoop_served[bank]++;
    snoop_wait_start[bank] = -1;
  endtask

  // DIRECTED HIT LATENCY
  // One request on an idle crossbar must reach P0 three cycles after it is
  // sent and its first beat must reach the core twelve cycles after.
  int directed_p0;
  int directed_first;
  int directed_sent;

  initial begin
    int cycles;
    int credit_wait;
    if (!$value$plusargs("requests=%d", requests_target)) requests_target = 300;
    if (!$value$plusargs("snoops=%d", snoop_pct)) snoop_pct = 30;
    if (!$value$plusargs("writebacks=%d", writeback_pct)) writeback_pct = 20;
    if (!$value$plusargs("open=%d", open_mode)) open_mode = 0;
    if (!$value$plusargs("ok=%d", ok_pct)) ok_pct = 90;
    if (!$value$plusargs("rsp_credits=%d", rsp_credit_init)) rsp_credit_init = 2;
    if (!$value$plusargs("flood=%s", flood)) flood = "";
    if (!$value$plusargs("target=%d", flood_target)) flood_target = 0;
    if (!$value$plusargs("messages=%d", flood_messages)) flood_messages = 4000;
    if (!$value$plusargs("slot_hold=%d", slot_hold)) slot_hold = 4;
    if (!$value$plusargs("snp_credit_pct=%d", snp_credit_pct)) snp_credit_pct = 100;
    if (!$value$plusargs("early=%d", early_pct)) early_pct = 0;
    if (early_pct > 0 && flood != "") fail("early responses need mixed traffic");
    if (flood != "") begin
      requests_target = 0;
      writeback_pct   = 0;
      if (flood == "srsp") snoop_pct = 0;
      else if (flood != "snoop") fail($sformatf("unknown flood %s", flood));
      if ((flood == "srsp" && flood_target >= BANKS) || (flood == "snoop" && flood_target >= N))
        fail("flood target out of range");
    end
    flood_sent = 0;
    srsp_wait_max = 0;
    snoop_wait_max = 0;
    snoop_wait_cycles_max = 0;

    errors = 0;
    passed = 0;
    early_one = 0;
    early_several = 0;
    early_queued = 0;
    blind_answers = 0;
    arrival_answers = 0;
    second_answers = 0;
    wrong_index_sent = 0;
    no_bank_sent = 0;
    injected_withdrawn = 0;
    hit_latency_min = 1 << 30;
    hit_latency_max = 0;
    hit_latency_count = 0;
    core_ready = '0;
    req_valid = '0;
    srsp_valid = '0;
    ack_valid = '0;
    rsp_credit = '0;
    snp_credit = '0;
    bank_req_open = '0;
    bank_src_ok = '0;
    bank_rspd_valid = '0;
    bank_rspc_valid = '0;
    bank_snp_valid = '0;
    bank_srsp_ready = '0;
    for (int c = 0; c < N; c++) begin
      core_req_credits[c] = 0;
      core_srsp_credits[c] = 0;
      core_ack_credits[c] = 0;
      rsp_credit_owed[c] = rsp_credit_init;
      snp_credit_owed[c] = 1;
      requests_sent[c] = 0;
      responses_done[c] = 0;
      wb_outstanding[c] = 0;
      srsp_beat[c] = 0;
      rsp_beats[c] = 0;
      srsp_waiting[c] = 0;
      srsp_served[c] = 0;
      kept_sent[c] = 0;
      kept_taken[c] = 0;
      aim_state[c] = AIM_OFF;
      for (int t = 0; t < 64; t++) txn_busy[c][t] = 0;
      for (int t = 0; t < 256; t++) begin
        port_open[c][t]  = 0;
        snoop_seen[c][t] = -1;
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      for (int c = 0; c < N; c++) begin
        bank_credit[b][c] = RSP_SLOTS;
        wback_credit[b][c] = 2;
        srsp_slot_busy[b][c] = 0;
      end
      for (int t = 0; t < 32; t++) tracker_busy[b][t] = 0;
      for (int t = 0; t < 64; t++) begin
        snoop_busy[b][t] = 0;
        snoop_at_port[b][t] = 0;
        snoop_handoff[b][t] = 0;
      end
      for (int c = 0; c < N; c++) snoop_to_core[b][c] = -1;
      srsp_beat_seen[b] = 0;
      pending_snoop[b] = 0;
      pending_snoop_idx[b] = 0;
      snoop_wait_start[b] = -1;
      snoop_served[b] = 0;
    end

    repeat (3) @(negedge clk);
    if (l2_ready != '0) fail("link ready high in reset");
    rst_n = 1'b1;
    @(negedge clk);
    if (l2_ready != '1) fail("link ready not raised after reset");
    core_ready = '1;

    // credits only after initialization
    repeat (10) begin
      @(negedge clk);
      for (int c = 0; c < N; c++) begin
        if (req_credit[c]) fail("REQ credit before initialization finished");
        if (srsp_credit[c]) core_srsp_credits[c]++;
        if (ack_credit[c]) core_ack_credits[c]++;
        if (rsp_credit_owed[c] > 0) begin
          rsp_credit[c] = 1'b1;
          rsp_credit_owed[c]--;
        end else rsp_credit[c] = 1'b0;
        if (snp_credit_owed[c] > 0) begin
          snp_credit[c] = 1'b1;
          snp_credit_owed[c]--;
        end else snp_credit[c] = 1'b0;
      end
      for (int b = 0; b < BANKS; b++) begin
        for (int s = 0; s < NSRC; s++) bank_src_ok[b*NSRC+s] = s < N;
        bank_req_open[b] = 1'b1;
        for (int c = 0; c < N; c++) bank_srsp_ready[b*N+c] = 1'b1;
      end
    end
    rsp_credit = '0;
    snp_credit = '0;
    for (int c = 0; c < N; c++) begin
      if (core_srsp_credits[c] != 2 || core_ack_credits[c] != 4)
        fail($sformatf(
             "core %0d got %0d SRSP and %0d ACK credits",
             c,
             core_srsp_credits[c],
             core_ack_credits[c]
             ));
    end
    init_done = 1'b1;
    repeat (6) begin
      @(negedge clk);
      for (int c = 0; c < N; c++) if (req_credit[c]) core_req_credits[c]++;
    end
    for (int c = 0; c < N; c++)
    if (core_req_credits[c] != 3)
      fail($sformatf("core %0d got %0d REQ credits", c, core_req_credits[c]));

    // directed request from core 0, bank open every cycle
    directed_sent = cycle;
    req_valid[0] = 1'b1;
    req_opcode[1:0] = REQ_RS;
    req_addr[43:0] = 44'h123_4567_8940;
    req_txn[5:0] = 6'd5;
    core_req_credits[0]--;
    directed_p0 = -1;
    directed_first = -1;
    @(negedge clk);
    req_valid[0] = 1'b0;
    for (int i = 0; i < 20; i++) begin
      int b;
      b = home_bank(38'h0_4d15_9e25);
      if (xbar_req_valid != '0 && directed_p0 < 0) begin
        directed_p0 = cycle;
        if (xbar_req_valid != (1 << b)) fail("directed request reached the wrong bank");
        data_plan[b][cycle+BANK_LATENCY]   = '{1, 0, RSP_DS, 6'd5, {2'(b), 5'd0}, 38'd0, 1'b0};
        data_plan[b][cycle+BANK_LATENCY+1] = '{1, 0, RSP_DS, 6'd5, {2'(b), 5'd0}, 38'd0, 1'b1};
      end
      bank_rspd_valid = '0;
      if (data_plan[b].exists(cycle)) begin
        bank_rspd_valid[b] = 1'b1;
        bank_rspd_dest[b*4+:4] = 4'd0;
        bank_rspd_opcode[b*3+:3] = RSP_DS;
        bank_rspd_txn[b*6+:6] = 6'd5;
        bank_rspd_ctag[b*7+:7] = {2'(b), 5'd0};
        bank_rspd_status[b*2+:2] = 2'd0;
        bank_rspd_half[b] = data_plan[b][cycle].half;
        bank_rspd_last[b] = data_plan[b][cycle].half;
        bank_rspd_data[b*BEAT+:BEAT] = '0;
        data_plan[b].delete(cycle);
      end
      if (rsp_valid[0] && directed_first < 0) directed_first = cycle;
      if (req_credit[0]) core_req_credits[0]++;
      @(negedge clk);
    end
    bank_rspd_valid = '0;
    if (directed_p0 - directed_sent != P0_CYCLES)
      fail($sformatf("request reached P0 after %0d cycles", directed_p0 - directed_sent));
    if (directed_first - directed_sent != HIT_CYCLES)
      fail($sformatf("first beat reached the core after %0d cycles", directed_first - directed_sent
           ));
    // the directed response left its slot and still owes a CompAck
    for (int b = 0; b < BANKS; b++) for (int c = 0; c < N; c++) bank_credit[b][c] = RSP_SLOTS;
    rsp_credit_owed[0] = 1;
    ack_pending[0].push_back({2'(home_bank(38'h0_4d15_9e25)), 5'd0});
    tracker_busy[home_bank(38'h0_4d15_9e25)][0] = 1;
    tracker_core[home_bank(38'h0_4d15_9e25)][0] = 0;

    // random traffic
    cycles = 0;
    credit_wait = 0;
    while (cycles < 200000) begin
      bit done;
      @(negedge clk);
      for (int c = 0; c < N; c++) core_step(c);
      for (int b = 0; b < BANKS; b++) bank_drive_ready(b);
      #1;
      for (int c = 0; c < N; c++) if (xbar_srsp_take[c] && adp_srsp_last[c]) kept_taken[c]++;
      if (flood == "srsp") srsp_fairness(flood_target);
      for (int b = 0; b < BANKS; b++) bank_step(b);
      cycles++;
      done = 1;
      for (int c = 0; c < N; c++) begin
        if (requests_sent[c] < requests_target || responses_done[c] < requests_target
            || wb_outstanding[c] != 0 || srsp_pending[c].size() != 0
            || srsp_sent[c].size() != 0 || ack_pending[c].size() != 0
            || injected[c].size() != 0 || srsp_beat[c] != 0)
          done = 0;
      end
      if (flood != "" && flood_sent < flood_messages) done = 0;
      for (int b = 0; b < BANKS; b++) begin
        if (pending_snoop[b]) done = 0;
        for (int t = 0; t < 64; t++) if (snoop_busy[b][t]) done = 0;
        for (int t = 0; t < 32; t++) if (tracker_busy[b][t]) done = 0;
      end

      // every SRSP credit comes back, dropped messages included
      if (done) begin
        for (int c = 0; c < N; c++) begin
          if (core_srsp_credits[c] != 2) begin
            done = 0;
            if (credit_wait > 40)
              fail($sformatf(
                   "core %0d holds %0d of its 2 SRSP credits after the traffic drained",
                   c,
                   core_srsp_credits[c]
                   ));
          end
        end
        credit_wait++;
      end else credit_wait = 0;
      if (done) break;
    end
    if (cycles >= 200000) fail("traffic did not drain");

    $display(
        "port: %0d requests, %0d responses, %0d snoops, %0d snoop responses and writebacks, %0d acks in %0d cycles",
        total_requests, total_responses, total_snoops, total_srsp, total_acks, cycles);
    $display("port: directed hit %0d cycles to P0, %0d to the first beat",
             directed_p0 - directed_sent, directed_first - directed_sent);
    // Flood runs send no requests, so they have no loaded figure.
    if (hit_latency_count > 0)
      $display("port: loaded first beat %0d..%0d cycles over %0d responses", hit_latency_min,
               hit_latency_max, hit_latency_count);
    if (flood == "srsp") begin
      int least;
      least = flood_messages;
      for (int c = 0; c < N; c++) begin
        $display("port: core %0d had %0d messages taken by bank %0d", c, srsp_served[c],
                 flood_target);
        if (srsp_served[c] < least) least = srsp_served[c];
      end
      $display("port: at most %0d messages of other cores taken while one waited", srsp_wait_max);
      if (least * N * 2 < flood_messages)
        fail($sformatf("a core had only %0d messages taken", least));
    end
    if (flood == "snoop") begin
      int least;
      least = flood_messages;
      for (int b = 0; b < BANKS; b++) begin
        $display("port: bank %0d had %0d snoops taken by core %0d", b, snoop_served[b],
                 flood_target);
        if (snoop_served[b] < least) least = snoop_served[b];
      end
      $display("port: at most %0d snoops of other banks and %0d cycles while one waited",
               snoop_wait_max, snoop_wait_cycles_max);
      if (least * BANKS * 2 < flood_messages)
        fail($sformatf("a bank had only %0d snoops taken", least));
    end
    if (early_pct > 0) begin
      string missing;
      $display(
          "port: early responses %0d one cycle and %0d more cycles ahead of their snoop, %0d of them queued behind a kept message",
          early_one, early_several, early_queued);
      $display(
          "port: %0d blind answers in their snoop's cycle, %0d answers sent as the snoop arrived, %0d withdrawn",
          blind_answers, arrival_answers, injected_withdrawn);
      $display("port: %0d second answers, %0d wrong indices, %0d banks not built", second_answers,
               wrong_index_sent, no_bank_sent);
      missing = "";
      if (early_one == 0) missing = {missing, " one cycle ahead"};
      if (early_several == 0) missing = {missing, " more cycles ahead"};
      if (early_queued == 0) missing = {missing, " queued"};
      if (blind_answers == 0) missing = {missing, " blind"};
      if (second_answers == 0) missing = {missing, " second answer"};
      if (wrong_index_sent == 0) missing = {missing, " wrong index"};
      if (BANKS < 4 && no_bank_sent == 0) missing = {missing, " bank not built"};
      if (missing != "") fail({"early response cases never sent:", missing});
    end
    passed = errors == 0;
    $finish;
  end

  final if (passed) $display("TEST PASSED");

endmodule
