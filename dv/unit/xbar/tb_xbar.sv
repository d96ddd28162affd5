// Unit testbench for the crossbar request and response paths of every source.
module tb_xbar;

  parameter int BANKS = 4;

  localparam int N = 8;
  localparam int NSRC = 10;
  localparam int NREQ = N + 1;
  localparam int SRC_IO = N;
  localparam int SRC_PF = N + 1;
  localparam int POOL = 3;
  localparam int BEAT = 256;
  localparam int LINE = 512;
  localparam int STRB = 64;
  localparam int BOUND = 2 * (NSRC - 1) - 1;  // grants to others an eligible head can see

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // ADAPTER SIDE
  logic [N*BANKS-1:0] adp_req_valid;
  logic [N*BANKS*2-1:0] adp_req_head;
  logic [N*POOL-1:0] adp_req_alloc;
  logic [N*BANKS*2-1:0] adp_req_opcode;
  logic [N*BANKS*44-1:0] adp_req_addr;
  logic [N*BANKS*6-1:0] adp_req_txn;
  logic [N*BANKS*4-1:0] adp_req_amo_op;
  logic [N*BANKS-1:0] adp_req_amo_size;
  logic [N*BANKS*64-1:0] adp_req_amo_data;
  wire [NREQ*BANKS-1:0] xbar_req_grant;
  wire [NREQ*BANKS-1:0] xbar_rspd_valid;
  wire [NREQ*BANKS-1:0] xbar_rspc_valid;
  logic [N*BANKS-1:0] adp_rsp_free;
  logic [N*BANKS-1:0] adp_wback_free;

  // I/O PORT AND PREFETCHER SIDE
  logic [BANKS-1:0] iop_req_valid;
  logic [BANKS*3-1:0] iop_req_opcode;
  logic [BANKS*44-1:0] iop_req_addr;
  logic [BANKS*6-1:0] iop_req_txn;
  logic [BANKS*LINE-1:0] iop_req_wdata;
  logic [BANKS*STRB-1:0] iop_req_wstrb;
  logic [BANKS-1:0] iop_rsp_free;
  logic [BANKS-1:0] pf_req_valid;
  logic [BANKS*3-1:0] pf_req_opcode;
  logic [BANKS*44-1:0] pf_req_addr;
  logic [BANKS*3-1:0] pf_req_core;
  wire [BANKS-1:0] xbar_pf_grant;

  // BANK SIDE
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
  wire [BANKS*LINE-1:0] xbar_req_wdata;
  wire [BANKS*STRB-1:0] xbar_req_wstrb;
  logic [BANKS-1:0] bank_rspd_valid;
  logic [BANKS*4-1:0] bank_rspd_dest;
  logic [BANKS-1:0] bank_rspc_valid;
  logic [BANKS*4-1:0] bank_rspc_dest;
  wire [BANKS*NSRC-1:0] xbar_rsp_free;
  wire [BANKS*N-1:0] xbar_wback_free;

  // SNOOP, SNOOP RESPONSE AND ACK PATHS (idle here, covered by the port bench)
  wire [N*BANKS-1:0] xbar_snp_valid;
  wire [BANKS*N-1:0] xbar_snp_ready;
  wire [N-1:0] xbar_srsp_take;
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

  cl2_xbar #(
      .BANKS(BANKS)
  ) dut (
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
      .iop_req_valid    (iop_req_valid),
      .iop_req_opcode   (iop_req_opcode),
      .iop_req_addr     (iop_req_addr),
      .iop_req_txn      (iop_req_txn),
      .iop_req_wdata    (iop_req_wdata),
      .iop_req_wstrb    (iop_req_wstrb),
      .xbar_req_grant   (xbar_req_grant),
      .pf_req_valid     (pf_req_valid),
      .pf_req_opcode    (pf_req_opcode),
      .pf_req_addr      (pf_req_addr),
      .pf_req_core      (pf_req_core),
      .xbar_pf_grant    (xbar_pf_grant),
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
      .xbar_req_wdata   (xbar_req_wdata),
      .xbar_req_wstrb   (xbar_req_wstrb),
      .bank_rspd_valid  (bank_rspd_valid),
      .bank_rspd_dest   (bank_rspd_dest),
      .xbar_rspd_valid  (xbar_rspd_valid),
      .bank_rspc_valid  (bank_rspc_valid),
      .bank_rspc_dest   (bank_rspc_dest),
      .xbar_rspc_valid  (xbar_rspc_valid),
      .adp_rsp_free     (adp_rsp_free),
      .adp_wback_free   (adp_wback_free),
      .iop_rsp_free     (iop_rsp_free),
      .xbar_rsp_free    (xbar_rsp_free),
      .xbar_wback_free  (xbar_wback_free),
      .bank_snp_valid   ('0),
      .bank_snp_core    ('0),
      .adp_snp_ready    ('0),
      .xbar_snp_ready   (xbar_snp_ready),
      .xbar_snp_valid   (xbar_snp_valid),
      .adp_srsp_valid   ('0),
      .adp_srsp_bank    ('0),
      .adp_srsp_opcode  ('0),
      .adp_srsp_addr    ('0),
      .adp_srsp_stag    ('0),
      .adp_srsp_txn     ('0),
      .adp_srsp_last    ('0),
      .adp_srsp_data    ('0),
      .xbar_srsp_take   (xbar_srsp_take),
      .bank_srsp_ready  ('0),
      .xbar_srsp_valid  (xbar_srsp_valid),
      .xbar_srsp_core   (xbar_srsp_core),
      .xbar_srsp_opcode (xbar_srsp_opcode),
      .xbar_srsp_addr   (xbar_srsp_addr),
      .xbar_srsp_stag   (xbar_srsp_stag),
      .xbar_srsp_txn    (xbar_srsp_txn),
      .xbar_srsp_last   (xbar_srsp_last),
      .xbar_srsp_data   (xbar_srsp_data),
      .adp_ack_valid    ('0),
      .adp_ack_ctag     ('0),
      .xbar_ack_valid   (xbar_ack_valid),
      .xbar_ack_tracker (xbar_ack_tracker)
  );

  // REQUESTS
  typedef struct {
    longint unsigned seq;
    int bank;
    int slot;  // pool entry of a core request
    logic [2:0] opcode;
    logic [43:0] addr;
    logic [5:0] txn;
    logic [3:0] amo_op;
    logic amo_size;
    logic [63:0] amo_data;
    logic [LINE-1:0] wdata;
    logic [STRB-1:0] wstrb;
    logic [2:0] core;
  } request_t;

  request_t pool[N][$];  // core pool entries in arrival order, at most POOL
  logic [POOL-1:0] slot_busy[N];
  request_t io_queue[BANKS][$];
  request_t pf_queue[BANKS][$];
  longint unsigned next_seq;
  longint unsigned next_seq_at_cycle_start;  // entries from here on were allocated this cycle
  logic [NREQ*BANKS-1:0] grant_seen;  // grants of the last cycle, heads leave now
  logic [BANKS-1:0] pf_grant_seen;

  // STIMULUS KNOBS
  int cycles;
  int core_pct;
  int io_pct;
  int pf_pct;
  int ok_pct;
  int open_pct;
  int rsp_pct;
  int quiet;  // cycles of each spell without core or I/O arrivals
  int period;  // cycles from one quiet spell to the next

  // CHECK STATE
  longint unsigned watched[BANKS][NREQ];
  int waited[BANKS][NREQ];
  int max_waited;
  int grants_per_src[NSRC];
  int fill_slots;  // open slots that only the prefetcher could use
  int quiet_spells;
  int spell_fill_start;
  int rsp_checked;
  int errors;
  bit passed;
  request_t shown[BANKS][NSRC];  // heads on view in the current cycle
  logic [BANKS*NSRC-1:0] shown_valid;
  logic [BANKS*NSRC-1:0] eligible_q;  // valid and eligible in the decision cycle
  logic [BANKS-1:0] open_q;
  logic [BANKS*NSRC-1:0] prev_grant;  // grants on view in the decision cycle

  task automatic fail(input string text);
    $display("TEST FAILED: %s (time %0t)", text, $time);
    errors++;
    $fatal(1, "xbar check failed");
  endtask

  function automatic request_t random_request(input int bank, input int kind);
    request_t r;
    r.seq = next_seq;
    next_seq++;
    r.bank = bank;
    r.slot = 0;
    r.addr = {$urandom(), $urandom()};
    r.txn = 6'($urandom());
    r.amo_op = 4'($urandom());
    r.amo_size = 1'($urandom());
    r.amo_data = {$urandom(), $urandom()};
    r.core = 3'($urandom());
    r.wstrb = '0;
    r.wdata = '0;
    case (kind)
      0: r.opcode = 3'($urandom_range(3));
      1: begin
        r.opcode = 3'($urandom_range(6, 4));
        for (int w = 0; w < LINE / 32; w++) r.wdata[w*32+:32] = $urandom();
        r.wstrb = (r.opcode == 3'd4) ? '0 : {$urandom(), $urandom()};
        r.addr[5:0] = '0;
      end
      default: begin
        r.opcode = 3'd7;
        r.addr[5:0] = '0;
      end
    endcase
    return r;
  endfunction

  // HEADS ON VIEW
  task automatic show_heads();
    shown_valid = '0;
    adp_req_valid = '0;
    adp_req_head = '0;
    adp_req_opcode = '0;
    adp_req_addr = '0;
    adp_req_txn = '0;
    adp_req_amo_op = '0;
    adp_req_amo_size = '0;
    adp_req_amo_data = '0;
    for (int c = 0; c < N; c++) begin
      for (int b = 0; b < BANKS; b++) begin
        foreach (pool[c][i]) begin
          if (pool[c][i].bank == b && pool[c][i].seq < next_seq_at_cycle_start) begin
            request_t r = pool[c][i];
            adp_req_valid[c*BANKS+b] = 1'b1;
            adp_req_head[(c*BANKS+b)*2+:2] = 2'(r.slot);
            adp_req_opcode[(c*BANKS+b)*2+:2] = r.opcode[1:0];
            adp_req_addr[(c*BANKS+b)*44+:44] = r.addr;
            adp_req_txn[(c*BANKS+b)*6+:6] = r.txn;
            adp_req_amo_op[(c*BANKS+b)*4+:4] = r.amo_op;
            adp_req_amo_size[c*BANKS+b] = r.amo_size;
            adp_req_amo_data[(c*BANKS+b)*64+:64] = r.amo_data;
            shown[b][c] = r;
            shown_valid[b*NSRC+c] = 1'b1;
            break;
          end
        end
      end
    end
    iop_req_valid = '0;
    pf_req_valid  = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (io_queue[b].size() != 0) begin
        request_t r = io_queue[b][0];
        iop_req_valid[b] = 1'b1;
        iop_req_opcode[b*3+:3] = r.opcode;
        iop_req_addr[b*44+:44] = r.addr;
        iop_req_txn[b*6+:6] = r.txn;
        iop_req_wdata[b*LINE+:LINE] = r.wdata;
        iop_req_wstrb[b*STRB+:STRB] = r.wstrb;
        shown[b][SRC_IO] = r;
        shown_valid[b*NSRC+SRC_IO] = 1'b1;
      end else begin
        // Fields of an idle head are left random, as a port may leave them.
        iop_req_opcode[b*3+:3] = 3'($urandom());
        iop_req_wstrb[b*STRB+:STRB] = {$urandom(), $urandom()};
      end
      if (pf_queue[b].size() != 0) begin
        request_t r = pf_queue[b][0];
        pf_req_valid[b] = 1'b1;
        pf_req_opcode[b*3+:3] = r.opcode;
        pf_req_addr[b*44+:44] = r.addr;
        pf_req_core[b*3+:3] = r.core;
        shown[b][SRC_PF] = r;
        shown_valid[b*NSRC+SRC_PF] = 1'b1;
      end
    end
  endtask

  // ARRIVALS
  // A core entry is allocated with a pulse and comes on view a cycle later.
  task automatic arrive(input bit hold);
    adp_req_alloc = '0;
    for (int c = 0; c < N; c++) begin
      if (!hold && $urandom_range(99) < core_pct && pool[c].size() < POOL) begin
        request_t r = random_request($urandom_range(BANKS - 1), 0);
        for (int e = 0; e < POOL; e++) begin
          if (!slot_busy[c][e]) begin
            r.slot = e;
            break;
          end
        end
        slot_busy[c][r.slot] = 1'b1;
        adp_req_alloc[c*POOL+r.slot] = 1'b1;
        pool[c].push_back(r);
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      if (!hold && $urandom_range(99) < io_pct && io_queue[b].size() < 2)
        io_queue[b].push_back(random_request(b, 1));
      if ($urandom_range(99) < pf_pct && pf_queue[b].size() < 2)
        pf_queue[b].push_back(random_request(b, 2));
    end
  endtask

  // HEADS LEAVE THE CYCLE AFTER THEIR GRANT
  task automatic retire();
    for (int b = 0; b < BANKS; b++) begin
      for (int c = 0; c < N; c++) begin
        if (grant_seen[c*BANKS+b]) begin
          foreach (pool[c][i]) begin
            if (pool[c][i].seq == shown[b][c].seq) begin
              slot_busy[c][pool[c][i].slot] = 1'b0;
              pool[c].delete(i);
              break;
            end
          end
        end
      end
      if (grant_seen[SRC_IO*BANKS+b]) void'(io_queue[b].pop_front());
      if (pf_grant_seen[b]) void'(pf_queue[b].pop_front());
    end
  endtask

  // REQUEST CHECKS
  task automatic check_requests();
    for (int b = 0; b < BANKS; b++) begin
      logic [NSRC-1:0] grants;
      for (int s = 0; s < NREQ; s++) grants[s] = xbar_req_grant[s*BANKS+b];
      grants[SRC_PF] = xbar_pf_grant[b];
      if ($countones(grants) > 1) fail($sformatf("bank %0d grants %b", b, grants));
      if (xbar_req_valid[b] != (grants != '0)) fail($sformatf("bank %0d valid without a grant", b));
      if (xbar_req_valid[b]) begin
        int s = int'(xbar_req_src[b*4+:4]);
        request_t r;
        if (s >= NSRC || !grants[s])
          fail($sformatf("bank %0d source %0d, grants %b", b, s, grants));
        if (!open_q[b]) fail($sformatf("bank %0d request in a slot that was not open", b));
        if (!eligible_q[b*NSRC+s]) fail($sformatf("bank %0d source %0d was not eligible", b, s));
        if (s == SRC_PF && (eligible_q[b*NSRC+:NSRC-1] & ~prev_grant[b*NSRC+:NSRC-1]) != '0)
          fail($sformatf("bank %0d prefetch granted over an eligible source", b));
        r = shown[b][s];
        if (xbar_req_opcode[b*3+:3] != r.opcode)
          fail($sformatf(
               "bank %0d source %0d opcode %0d, head %0d", b, s, xbar_req_opcode[b*3+:3], r.opcode
               ));
        if (xbar_req_addr[b*44+:44] != r.addr) fail($sformatf("bank %0d source %0d address", b, s));
        if (s < N) begin
          if (xbar_req_txn[b*6+:6] != r.txn || xbar_req_amo_op[b*4+:4] != r.amo_op
              || xbar_req_amo_size[b] != r.amo_size || xbar_req_amo_data[b*64+:64] != r.amo_data)
            fail($sformatf("bank %0d core %0d fields", b, s));
        end else begin
          if (xbar_req_amo_op[b*4+:4] != 0 || xbar_req_amo_size[b] || xbar_req_amo_data[b*64+:64] != 0)
            fail($sformatf("bank %0d source %0d carries AMO fields", b, s));
        end
        if (s == SRC_IO) begin
          if (xbar_req_txn[b*6+:6] != r.txn) fail($sformatf("bank %0d I/O transaction ID", b));
          if (xbar_req_wdata[b*LINE+:LINE] != r.wdata || xbar_req_wstrb[b*STRB+:STRB] != r.wstrb)
            fail($sformatf("bank %0d I/O write data", b));
        end else if (xbar_req_wstrb[b*STRB+:STRB] != 0) begin
          fail($sformatf("bank %0d source %0d carries write strobes", b, s));
        end
        if (s == SRC_PF && xbar_req_txn[b*6+:6] != {3'b000, r.core})
          fail($sformatf("bank %0d prefetch core %0d in ID %0d", b, r.core, xbar_req_txn[b*6+:6]));
        grants_per_src[s]++;
        count_wait(b, s);
      end

      // A slot that no source 0 to 8 can use must go to an eligible
      // prefetch head. A head granted in the cycle before is still on view
      // and is not eligible.
      if (open_q[b] && eligible_q[b*NSRC+SRC_PF] && !prev_grant[b*NSRC+SRC_PF]
          && (eligible_q[b*NSRC+:NREQ] & ~prev_grant[b*NSRC+:NREQ]) == '0) begin
        fill_slots++;
        if (!grants[SRC_PF]) fail($sformatf("bank %0d slot for the prefetch left unused", b));
      end
    end
  endtask

  // WAITING BOUND
  // An eligible head of sources 0 to 8 sees at most two rotations of the
  // others, and prefetches never count against it.
  task automatic count_wait(input int b, input int s);
    for (int t = 0; t < NREQ; t++) begin
      if (t != s && watched[b][t] != '1) begin
        waited[b][t]++;
        if (waited[b][t] > max_waited) max_waited = waited[b][t];
        if (waited[b][t] > BOUND)
          fail($sformatf(
               "bank %0d source %0d waited %0d grants, bound %0d", b, t, waited[b][t], BOUND));
      end
    end
  endtask

  task automatic track_wait();
    for (int b = 0; b < BANKS; b++) begin
      for (int s = 0; s < NREQ; s++) begin
        if (!(shown_valid[b*NSRC+s] && bank_src_ok[b*NSRC+s]) || watched[b][s] != shown[b][s].seq)
        begin
          waited[b][s]  = 0;
          watched[b][s] = shown_valid[b*NSRC+s] ? shown[b][s].seq : '1;
        end
      end
    end
  endtask

  // RESPONSE ROUTING
  // Every beat is a message of its own. A bank sends only into a free
  // response slot and flags a source eligible only while it has one, as the
  // crossbar checker's slot counts require.
  int slot_held[BANKS][NREQ];
  int wback_held[BANKS][N];  // control messages to a core, half of them in WbAck slots

  task automatic drive_responses();
    for (int b = 0; b < BANKS; b++) begin
      int d;
      d = $urandom_range(NREQ - 1);
      bank_rspd_valid[b] = $urandom_range(99) < rsp_pct && slot_held[b][d] < 2;
      bank_rspd_dest[b*4+:4] = 4'(d);
      if (bank_rspd_valid[b]) slot_held[b][d]++;
      d = $urandom_range(NREQ - 1);
      if (d < N && $urandom_range(1)) begin
        bank_rspc_valid[b] = $urandom_range(99) < rsp_pct && wback_held[b][d] < 2;
        if (bank_rspc_valid[b]) wback_held[b][d]++;
      end else begin
        bank_rspc_valid[b] = $urandom_range(99) < rsp_pct && slot_held[b][d] < 2;
        if (bank_rspc_valid[b]) slot_held[b][d]++;
      end
      bank_rspc_dest[b*4+:4] = 4'(d);
    end
    for (int b = 0; b < BANKS; b++) begin
      for (int c = 0; c < N; c++) begin
        adp_rsp_free[c*BANKS+b] = $urandom_range(1) && slot_held[b][c] > 0;
        if (adp_rsp_free[c*BANKS+b]) slot_held[b][c]--;
        adp_wback_free[c*BANKS+b] = $urandom_range(1) && wback_held[b][c] > 0;
        if (adp_wback_free[c*BANKS+b]) wback_held[b][c]--;
      end
      iop_rsp_free[b] = $urandom_range(1) && slot_held[b][SRC_IO] > 0;
      if (iop_rsp_free[b]) slot_held[b][SRC_IO]--;
    end
  endtask

  task automatic check_responses();
    for (int b = 0; b < BANKS; b++) begin
      for (int d = 0; d < NREQ; d++) begin
        logic want_d = bank_rspd_valid[b] && bank_rspd_dest[b*4+:4] == d;
        logic want_c = bank_rspc_valid[b] && bank_rspc_dest[b*4+:4] == d;
        if (xbar_rspd_valid[d*BANKS+b] != want_d)
          fail($sformatf("bank %0d data response for %0d routed wrong", b, d));
        if (xbar_rspc_valid[d*BANKS+b] != want_c)
          fail($sformatf("bank %0d control response for %0d routed wrong", b, d));
        if (want_d || want_c) rsp_checked++;
      end
      for (int c = 0; c < N; c++) begin
        if (xbar_rsp_free[b*NSRC+c] != adp_rsp_free[c*BANKS+b])
          fail($sformatf("bank %0d slot free of core %0d", b, c));
        if (xbar_wback_free[b*N+c] != adp_wback_free[c*BANKS+b])
          fail($sformatf("bank %0d WbAck slot free of core %0d", b, c));
      end
      if (xbar_rsp_free[b*NSRC+SRC_IO] != iop_rsp_free[b])
        fail($sformatf("bank %0d slot free of the I/O port", b));
      if (xbar_rsp_free[b*NSRC+SRC_PF]) fail($sformatf("bank %0d slot free for the prefetcher", b));
    end
  endtask

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("core=%d", core_pct)) core_pct = 20;
    if (!$value$plusargs("io=%d", io_pct)) io_pct = 20;
    if (!$value$plusargs("pf=%d", pf_pct)) pf_pct = 20;
    if (!$value$plusargs("ok=%d", ok_pct)) ok_pct = 70;
    if (!$value$plusargs("open=%d", open_pct)) open_pct = 60;
    if (!$value$plusargs("rsp=%d", rsp_pct)) rsp_pct = 50;
    if (!$value$plusargs("quiet=%d", quiet)) quiet = 0;
    if (!$value$plusargs("period=%d", period)) period = 1000;

    next_seq = 0;
    next_seq_at_cycle_start = 0;
    errors = 0;
    passed = 1'b0;
    max_waited = 0;
    rsp_checked = 0;
    fill_slots = 0;
    quiet_spells = 0;
    spell_fill_start = 0;
    grant_seen = '0;
    pf_grant_seen = '0;
    prev_grant = '0;
    eligible_q = '0;
    open_q = '0;
    for (int c = 0; c < N; c++) slot_busy[c] = '0;
    for (int s = 0; s < NSRC; s++) grants_per_src[s] = 0;
    for (int b = 0; b < BANKS; b++) begin
      for (int s = 0; s < NREQ; s++) begin
        watched[b][s] = '1;
        waited[b][s]  = 0;
      end
    end
    adp_req_alloc = '0;
    iop_req_addr  = '0;
    iop_req_txn   = '0;
    iop_req_wdata = '0;
    pf_req_opcode = '0;
    pf_req_addr   = '0;
    pf_req_core   = '0;
    bank_src_ok   = '0;
    bank_req_open = '0;
    show_heads();
    drive_responses();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      check_requests();
      check_responses();

      // Grants of this cycle remove their heads at the end of the next one.
      retire();
      grant_seen = xbar_req_grant;
      pf_grant_seen = xbar_pf_grant;
      for (int b = 0; b < BANKS; b++) begin
        for (int s = 0; s < NREQ; s++) prev_grant[b*NSRC+s] = xbar_req_grant[s*BANKS+b];
        prev_grant[b*NSRC+SRC_PF] = xbar_pf_grant[b];
      end

      // Cores and the I/O port stop sending for a while, so the prefetcher
      // must get the slots that the others leave unused.
      if (quiet != 0 && cycle % period == period - quiet) spell_fill_start = grants_per_src[SRC_PF];
      if (quiet != 0 && cycle % period == period - 1) begin
        quiet_spells++;
        if (grants_per_src[SRC_PF] == spell_fill_start)
          fail($sformatf("no prefetch granted in a quiet spell of %0d cycles", quiet));
      end

      next_seq_at_cycle_start = next_seq;
      arrive(quiet != 0 && cycle % period >= period - quiet);
      show_heads();
      for (int b = 0; b < BANKS; b++)
      for (int src = 0; src < NSRC; src++)
      bank_src_ok[b*NSRC+src] = $urandom_range(99) < ok_pct &&
          (src >= NREQ || slot_held[b][src] < 2);
      for (int b = 0; b < BANKS; b++) bank_req_open[b] = $urandom_range(99) < open_pct;
      track_wait();
      eligible_q = shown_valid & bank_src_ok;
      open_q = bank_req_open & ~xbar_req_valid;
      drive_responses();
    end

    for (int s = 0; s < NREQ; s++) begin
      if (grants_per_src[s] == 0) fail($sformatf("source %0d never granted", s));
    end
    if (fill_slots == 0) fail("no slot was left for the prefetcher");
    if (rsp_checked == 0) fail("no responses routed");
    begin
      string counts = "";
      for (int s = 0; s < NSRC; s++) counts = {counts, $sformatf(" %0d", grants_per_src[s])};
      $display("xbar: %0d cycles, grants per source%s, %0d prefetch slots, %0d quiet spells, longest head wait %0d grants (bound %0d)",
               cycles, counts, fill_slots, quiet_spells, max_waited, BOUND);
    end
    passed = errors == 0;
    $finish;
  end

  final if (passed) $display("TEST PASSED");

  // WATCHDOG
  initial begin
    int limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = 20000;
    repeat (limit + 100) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

endmodule
