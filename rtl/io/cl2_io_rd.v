// Read half of the I/O port: read bursts, line splitter, read slots and the R sequencer.
module cl2_io_rd #(
    parameter integer BANKS  = 4,
    parameter integer SETS   = 512,
    parameter integer SLOTS  = 64,   // read line operations, one line of buffer each
    parameter integer BURSTS = 64
) (
    clk,
    rst_n,
    ar_in_take,
    ar_in_line,
    ar_hold,
    ar_valid,
    ar_id,
    ar_addr,
    ar_len,
    ar_size,
    ar_burst,
    ar_pop,
    head_slot,
    rd_head,
    rd_issue,
    rd_cand_valid,
    rd_cand_slot,
    rd_head_addr,
    xbar_rspd_valid,
    bank_rspd_status,
    bank_rspd_txn,
    bank_rspd_half,
    bank_rspd_data,
    io_axi_rvalid,
    io_axi_rready,
    io_axi_rid,
    io_axi_rdata,
    io_axi_rresp,
    io_axi_rlast
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, each unit uses a few
  /* verilator lint_off UNUSEDSIGNAL */  // hash helpers read only some address bits
  `include "cl2_defs.vh"
  `include "cl2_geom.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOTS_PER_BANK = SLOTS / BANKS;
  localparam integer SLOT_W = $clog2(SLOTS_PER_BANK);
  localparam integer GID_W = $clog2(SLOTS);
  localparam integer BANK_IDX_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam integer BURST_W = $clog2(BURSTS);
  localparam integer OFFSET_W = 12;
  localparam integer PAGE_W = CL2_PA_W - OFFSET_W;
  localparam integer LINE_IDX_W = OFFSET_W - CL2_OFFSET_W;
  localparam integer LINES_W = 6;
  localparam integer ROWS = 2 * SLOTS_PER_BANK;
  localparam integer ROW_W = SLOT_W + 1;
  localparam integer R_DEPTH = 4;
  localparam integer R_COUNT_W = 3;
  localparam integer AXI_LEN_W = 8;
  localparam integer AXI_SIZE_W = 3;
  localparam integer AXI_BURST_W = 2;
  localparam integer AXI_RESP_W = 2;
  localparam integer R_W = CL2_IO_ID_W + AXI_RESP_W + 1 + CL2_BEAT_W;
  localparam integer HALF_LSB = CL2_OFFSET_W - 1;
  localparam [R_COUNT_W-1:0] R_FULL = R_DEPTH[R_COUNT_W-1:0];
  localparam integer WAIT_W = 7;  // lines of a bank accepted and not yet granted
  localparam integer WAIT_CAP = 2;
  localparam [WAIT_W-1:0] WAIT_LIMIT = WAIT_CAP[WAIT_W-1:0];

  input wire clk;
  input wire rst_n;

  // AR HANDSHAKE
  input wire ar_in_take;
  input wire [CL2_LA_W-1:0] ar_in_line;
  output reg ar_hold;  // hold ARREADY, a bank has WAIT_CAP lines waiting

  // AR QUEUE HEAD
  input wire ar_valid;
  input wire [CL2_IO_ID_W-1:0] ar_id;
  input wire [CL2_PA_W-1:0] ar_addr;
  input wire [AXI_LEN_W-1:0] ar_len;
  input wire [AXI_SIZE_W-1:0] ar_size;
  input wire [AXI_BURST_W-1:0] ar_burst;
  output wire ar_pop;

  // HEADS
  input wire [BANKS*SLOT_W-1:0] head_slot;
  input wire [BANKS-1:0] rd_head;  // the head of the bank is a read
  input wire [BANKS-1:0] rd_issue;  // the read head of the bank is granted
  output wire [BANKS-1:0] rd_cand_valid;
  output wire [BANKS*SLOT_W-1:0] rd_cand_slot;
  output reg [BANKS*CL2_PA_W-1:0] rd_head_addr;

  // READ DATA FROM THE BANKS
  input wire [BANKS-1:0] xbar_rspd_valid;
  input wire [BANKS*CL2_STATUS_W-1:0] bank_rspd_status;
  input wire [BANKS*CL2_TXN_W-1:0] bank_rspd_txn;
  input wire [BANKS-1:0] bank_rspd_half;
  input wire [BANKS*CL2_BEAT_W-1:0] bank_rspd_data;

  // R CHANNEL
  output wire io_axi_rvalid;
  input wire io_axi_rready;
  output wire [CL2_IO_ID_W-1:0] io_axi_rid;
  output wire [CL2_BEAT_W-1:0] io_axi_rdata;
  output wire [AXI_RESP_W-1:0] io_axi_rresp;
  output wire io_axi_rlast;

  // SLOT NUMBER FROM BANK AND SLOT IN BANK
  /* verilator lint_off UNUSEDSIGNAL */  // each helper drops some input bits
  function automatic [GID_W-1:0] gid_of;
    input [BANK_IDX_W-1:0] bank;
    input [SLOT_W-1:0] slot;
    reg [BANK_IDX_W+SLOT_W-1:0] number;
    begin
      number = {bank, slot};
      gid_of = number[GID_W-1:0];
    end
  endfunction

  function automatic [BANK_IDX_W-1:0] bank_of_gid;
    input [GID_W-1:0] gid;
    reg [BANK_IDX_W+SLOT_W-1:0] number;
    begin
      number = {(BANK_IDX_W + SLOT_W) {1'b0}};
      number[GID_W-1:0] = gid;
      bank_of_gid = number[BANK_IDX_W+SLOT_W-1:SLOT_W];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function [AXI_RESP_W-1:0] resp_of;
    input [CL2_STATUS_W-1:0] status;
    begin
      case (status)
        CL2_STATUS_OKAY: resp_of = CL2_AXI_OKAY;
        CL2_STATUS_DEC_ERR: resp_of = CL2_AXI_DECERR;
        default: resp_of = CL2_AXI_SLVERR;
      endcase
    end
  endfunction

  // READ BURSTS
  reg [BURSTS-1:0] rb_valid;
  reg [BURSTS-1:0] rb_err;
  reg [BURSTS-1:0] rb_tail;  // youngest burst of its ID
  reg [BURSTS-1:0] rb_pred_valid;  // an older burst of the ID still sends R
  reg [BURSTS*BURST_W-1:0] rb_pred;
  reg [BURSTS-1:0] rb_head_valid;
  reg [BURSTS*GID_W-1:0] rb_head;  // slot of the line of the next beat
  reg [2*BURSTS-1:0] rb_arrived;  // [burst*2+half] of the head slot
  reg [BURSTS-1:0] rb_head2_valid;  // the line after the head has a slot
  reg [BURSTS*GID_W-1:0] rb_head2;
  reg [2*BURSTS-1:0] rb_arrived2;
  reg [BURSTS*CL2_IO_ID_W-1:0] rb_id;
  reg [BURSTS-1:0] rb_half;  // of the next beat
  reg [BURSTS-1:0] rb_line_end;  // the next beat is the last one of its line
  reg [BURSTS-1:0] rb_last;  // the next beat is the last one of the burst
  reg [BURSTS*OFFSET_W-1:0] rb_next;  // beat after it
  reg [BURSTS*OFFSET_W-1:0] rb_mask;
  reg [BURSTS*AXI_SIZE_W-1:0] rb_size;
  reg [BURSTS*AXI_LEN_W-1:0] rb_left;  // beats after the next one
  wire [BURSTS*OFFSET_W-1:0] rb_step;

  // READ SLOTS
  wire [SLOTS-1:0] rs_busy;
  reg [SLOTS-1:0] rs_issued;
  reg [2*SLOTS-1:0] rs_arrived;  // [slot*2+half]
  reg [2*SLOTS*CL2_STATUS_W-1:0] rs_status;
  reg [SLOTS*CL2_LA_W-1:0] rs_line;
  reg [SLOTS-1:0] rs_crit;
  reg [SLOTS-1:0] rs_next_valid;  // the next line of the burst has a slot
  reg [SLOTS*GID_W-1:0] rs_next;

  /* verilator lint_off UNUSEDSIGNAL */  // checked by the bound assertions
  reg [BANKS*GID_W-1:0] head_gid;
  reg [BANKS*GID_W-1:0] rsp_gid;
  /* verilator lint_on UNUSEDSIGNAL */

  // SPLITTER
  reg sp_active;
  reg sp_first;
  reg [BURST_W-1:0] sp_burst;
  reg [PAGE_W-1:0] sp_page;
  reg [LINE_IDX_W-1:0] sp_line;
  reg [LINE_IDX_W-1:0] sp_line_mask;
  reg [LINES_W-1:0] sp_left;  // lines after the current one
  reg sp_crit;
  reg [GID_W-1:0] sp_prev;

  wire [CL2_LA_W-1:0] sp_la;
  /* verilator lint_off UNUSEDSIGNAL */  // bank numbers above BANKS are zero
  wire [CL2_BANK_ID_W-1:0] sp_bank_id;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BANK_IDX_W-1:0] sp_bank;
  wire sp_alloc;
  wire sp_done;
  wire [GID_W-1:0] sp_gid;
  wire [LINE_IDX_W-1:0] sp_line_next;
  reg [SLOT_W-1:0] sp_free_slot;
  reg [SLOTS-1:0] sp_onehot;
  reg [SLOTS-1:0] prev_onehot;
  reg [BURSTS-1:0] sp_burst_onehot;

  // LINES WAITING FOR A GRANT
  /* verilator lint_off UNUSEDSIGNAL */  // bank numbers above BANKS are zero
  wire [CL2_BANK_ID_W-1:0] in_bank_id;
  wire [CL2_BANK_ID_W-1:0] queue_bank_id;
  wire [CL2_BANK_ID_W-1:0] next_bank_id;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BANK_IDX_W-1:0] in_bank;
  wire [BANK_IDX_W-1:0] queue_bank;
  wire [BANK_IDX_W-1:0] next_bank;
  reg [BANKS*WAIT_W-1:0] wait_count;
  reg [BANKS*WAIT_W-1:0] wait_kept;  // without this cycle's handshake
  reg [BANKS*WAIT_W-1:0] wait_next;

  // POOLS
  wire [BANKS-1:0] pool_free_any;
  wire [BANKS*SLOT_W-1:0] pool_free_slot;
  reg [SLOTS-1:0] pool_free;
  reg [SLOTS-1:0] pool_eligible;
  wire [BANKS-1:0] pool_pick_valid;
  wire [BANKS*SLOT_W-1:0] pool_pick_slot;

  // AR DECODE
  wire ar_err;
  wire [AXI_SIZE_W-1:0] ar_size_clamped;
  wire [OFFSET_W-1:0] ar_mask;
  wire [LINES_W-1:0] ar_lines;
  wire [OFFSET_W-1:0] ar_next;
  reg rb_any_free;
  reg [BURSTS-1:0] free_before;  // a lower burst entry is free
  reg [BURST_W-1:0] rb_new;
  reg [BURSTS-1:0] pred_match;
  reg pred_found;
  reg [BURST_W-1:0] pred_idx;
  wire ar_take;

  // R SEQUENCER
  reg [BURSTS-1:0] beat_ready;
  reg [BURSTS-1:0] beat_frees;  // the beat is the last one of its slot
  reg [BURSTS-1:0] advance;  // the head moves on to the next line
  reg [BURSTS-1:0] sent;
  reg [BURSTS-1:0] ready_before;  // a lower burst is ready
  reg [BURSTS-1:0] lowest_ready;
  reg [BURSTS-1:0] sel_onehot;
  reg [BURSTS-1:0] sel_q;  // burst that sent the last beat
  reg [BURST_W-1:0] sel;
  reg [R_COUNT_W:0] in_flight;  // beats queued or in S1 and S2
  reg credit_ok;
  wire go;
  reg [BURSTS-1:0] retire;
  reg [BURSTS-1:0] new_onehot;
  reg [GID_W-1:0] sel_head;
  reg [GID_W-1:0] sel_head2;
  reg [CL2_IO_ID_W-1:0] sel_id;
  reg sel_half;
  reg sel_err;
  reg sel_last;
  reg sel_frees;
  reg sel_advance;
  wire [BANK_IDX_W-1:0] sel_bank;
  wire pred_retires;  // the tail of the new burst's ID sends its last beat

  // HEAD ARRIVALS AND LINKS
  reg [2*BURSTS-1:0] head_in;  // [burst*2+half] data for the head arrives
  reg [2*BURSTS-1:0] head2_in;
  reg [GID_W-1:0] split_head;
  reg [GID_W-1:0] split_head2;
  reg [BURSTS-1:0] link;  // the splitter links the line after the head
  reg refresh_q;  // the head moved on, fetch the line after it
  reg [BURSTS-1:0] refresh_onehot_q;
  reg [GID_W-1:0] refresh_from_q;
  reg refresh_valid;
  reg [GID_W-1:0] refresh_slot;
  reg [1:0] refresh_arrived;
  reg [BANKS-1:0] ram_re;
  wire [ROW_W-1:0] ram_raddr;
  wire [BANKS*CL2_BEAT_W-1:0] ram_rdata;

  reg beat_valid_s1;
  reg beat_err_s1;
  reg beat_last_s1;
  reg [BANK_IDX_W-1:0] beat_bank_s1;
  reg [CL2_IO_ID_W-1:0] beat_id_s1;
  reg [GID_W-1:0] beat_slot_s1;
  reg beat_half_s1;
  reg [CL2_STATUS_W-1:0] beat_status_s1;
  reg beat_valid_s2;
  reg beat_err_s2;
  reg beat_last_s2;
  reg [BANK_IDX_W-1:0] beat_bank_s2;
  reg [CL2_IO_ID_W-1:0] beat_id_s2;
  reg [AXI_RESP_W-1:0] beat_resp_s2;
  reg [CL2_BEAT_W-1:0] beat_data_s2;
  wire [R_COUNT_W-1:0] r_count;
  /* verilator lint_off UNUSEDSIGNAL */  // checked by the bound assertions
  wire r_fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [R_W-1:0] r_fifo_out;

  genvar gb;
  genvar gk;

  // AR DECODE
  cl2_io_decode u_decode (
      .axi_addr   (ar_addr[OFFSET_W-1:0]),
      .axi_len    (ar_len),
      .axi_size   (ar_size),
      .axi_burst  (ar_burst),
      .burst_err  (ar_err),
      .burst_size (ar_size_clamped),
      .burst_mask (ar_mask),
      .burst_lines(ar_lines)
  );

  cl2_io_step u_ar_step (
      .beat_addr(ar_addr[OFFSET_W-1:0]),
      .beat_size(ar_size_clamped),
      .beat_mask(ar_mask),
      .next_addr(ar_next)
  );

  // BURST ALLOCATION AND ID ORDER
  // The youngest burst of an ID is its tail, and a new burst of that ID
  // waits for it. A tail that sends its last beat in this cycle is no longer
  // waited for. An ID has at most one tail, so the match is one-hot.
  always @(*) begin : burst_alloc
    integer k;
    integer span;

    free_before = ~rb_valid << 1;
    for (span = 1; span < BURSTS; span = span * 2) begin
      free_before = free_before | (free_before << span);
    end
    new_onehot  = ~rb_valid & ~free_before;
    rb_any_free = rb_valid != {BURSTS{1'b1}};

    rb_new   = {BURST_W{1'b0}};
    pred_idx = {BURST_W{1'b0}};
    for (k = 0; k < BURSTS; k = k + 1) begin
      pred_match[k] = rb_valid[k] && rb_tail[k] && rb_id[k*CL2_IO_ID_W+:CL2_IO_ID_W] == ar_id;
      rb_new = rb_new | (k[BURST_W-1:0] & {BURST_W{new_onehot[k]}});
      pred_idx = pred_idx | (k[BURST_W-1:0] & {BURST_W{pred_match[k]}});
    end
    pred_found = pred_match != {BURSTS{1'b0}};
  end

  assign ar_take = ar_valid && rb_any_free && (!sp_active || sp_done);
  assign ar_pop = ar_take;

  // SPLITTER
  // One line per cycle into a free slot of the line's bank, in burst order.
  // The next burst is loaded in the cycle its predecessor allocates its last
  // line.
  assign sp_la = {sp_page, sp_line};
  assign sp_bank_id = cl2_bank_of(sp_la);
  assign sp_bank = sp_bank_id[BANK_IDX_W-1:0];
  assign sp_alloc = sp_active && pool_free_any[sp_bank];
  assign sp_done = sp_alloc && sp_left == {LINES_W{1'b0}};
  assign sp_gid = gid_of(sp_bank, sp_free_slot);
  assign sp_line_next = (sp_line & ~sp_line_mask) | ((sp_line + 1'b1) & sp_line_mask);

  always @(*) begin : split_decode
    integer b;
    integer g;
    integer k;

    sp_free_slot = {SLOT_W{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      sp_free_slot = sp_free_slot
          | (pool_free_slot[b*SLOT_W+:SLOT_W] & {SLOT_W{sp_bank == b[BANK_IDX_W-1:0]}});
    end
    for (g = 0; g < SLOTS; g = g + 1) begin
      sp_onehot[g]   = sp_gid == g[GID_W-1:0];
      prev_onehot[g] = sp_prev == g[GID_W-1:0];
    end
    for (k = 0; k < BURSTS; k = k + 1) begin
      sp_burst_onehot[k] = sp_burst == k[BURST_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_active <= 1'b0;
      sp_first  <= 1'b0;
    end else if (ar_take) begin
      sp_active <= !ar_err;
      sp_first  <= 1'b1;
    end else if (sp_alloc) begin
      sp_active <= !sp_done;
      sp_first  <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ar_take) begin
      sp_burst     <= rb_new;
      sp_page      <= ar_addr[CL2_PA_W-1:OFFSET_W];
      sp_line      <= ar_addr[OFFSET_W-1:CL2_OFFSET_W];
      sp_line_mask <= ar_mask[OFFSET_W-1:CL2_OFFSET_W];
      sp_left      <= ar_lines;
      sp_crit      <= ar_addr[HALF_LSB];
    end else if (sp_alloc) begin
      sp_line <= sp_line_next;
      sp_left <= sp_left - 1'b1;
      sp_prev <= sp_gid;
    end
  end

  // LINES WAITING FOR A GRANT
  // A line counts in its bank from the AR handshake (the first line of a
  // burst) or from the cycle the splitter moves on to it (the others) until
  // the bank grants it. ARREADY is held while any bank has WAIT_CAP lines
  // waiting, so a master that keeps ARVALID high queues at most that many
  // reads in front of a loaded bank. Lines granted and in flight toward
  // memory do not count.
  //
  // The hold looks at the count before this cycle's grants, which keeps
  // xbar_req_grant off the ARREADY output. A grant reopens ARREADY in the
  // next cycle. An error burst leaves the count a cycle after its handshake
  // and is not looked at, because ar_take depends on ARREADY.
  assign in_bank_id = cl2_bank_of(ar_in_line);
  assign queue_bank_id = cl2_bank_of(ar_addr[CL2_PA_W-1:CL2_OFFSET_W]);
  assign next_bank_id = cl2_bank_of({sp_page, sp_line_next});
  assign in_bank = in_bank_id[BANK_IDX_W-1:0];
  assign queue_bank = queue_bank_id[BANK_IDX_W-1:0];
  assign next_bank = next_bank_id[BANK_IDX_W-1:0];

  always @(*) begin : waiting_lines
    integer b;
    reg [WAIT_W-1:0] count;

    ar_hold = 1'b0;
    for (b = 0; b < BANKS; b = b + 1) begin
      count = wait_count[b*WAIT_W+:WAIT_W];
      if (sp_alloc && !sp_done && next_bank == b[BANK_IDX_W-1:0]) begin
        count = count + 1'b1;
      end
      ar_hold = ar_hold || count >= WAIT_LIMIT;
      if (rd_issue[b]) begin
        count = count - 1'b1;
      end
      wait_kept[b*WAIT_W+:WAIT_W] = count;
    end
  end

  always @(*) begin : waiting_next
    integer b;
    reg [WAIT_W-1:0] count;

    for (b = 0; b < BANKS; b = b + 1) begin
      count = wait_kept[b*WAIT_W+:WAIT_W];
      if (ar_take && ar_err && queue_bank == b[BANK_IDX_W-1:0]) begin
        count = count - 1'b1;
      end
      if (ar_in_take && in_bank == b[BANK_IDX_W-1:0]) begin
        count = count + 1'b1;
      end
      wait_next[b*WAIT_W+:WAIT_W] = count;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count <= {(BANKS * WAIT_W) {1'b0}};
    end else begin
      wait_count <= wait_next;
    end
  end

  // SLOT POOLS
  // The head slot is left out of the pick whether or not it is granted,
  // which keeps xbar_req_grant off the age matrices. The pick is only
  // loaded when the head is granted or empty.
  always @(*) begin : pool_masks
    integer b;
    integer s;

    for (b = 0; b < BANKS; b = b + 1) begin
      for (s = 0; s < SLOTS_PER_BANK; s = s + 1) begin
        pool_eligible[b*SLOTS_PER_BANK+s] = rs_busy[b*SLOTS_PER_BANK+s]
            && !rs_issued[b*SLOTS_PER_BANK+s]
            && !(rd_head[b] && head_slot[b*SLOT_W+:SLOT_W] == s[SLOT_W-1:0]);
      end
    end
  end

  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_pool
      cl2_io_age #(
          .SLOTS (SLOTS_PER_BANK),
          .SLOT_W(SLOT_W)
      ) u_pool (
          .clk        (clk),
          .rst_n      (rst_n),
          .alloc_valid(sp_alloc && sp_bank == gb),
          .free_mask  (pool_free[gb*SLOTS_PER_BANK+:SLOTS_PER_BANK]),
          .eligible   (pool_eligible[gb*SLOTS_PER_BANK+:SLOTS_PER_BANK]),
          .slot_busy  (rs_busy[gb*SLOTS_PER_BANK+:SLOTS_PER_BANK]),
          .free_any   (pool_free_any[gb]),
          .free_slot  (pool_free_slot[gb*SLOT_W+:SLOT_W]),
          .pick_valid (pool_pick_valid[gb]),
          .pick_slot  (pool_pick_slot[gb*SLOT_W+:SLOT_W])
      );

      // A line is offered in the cycle it takes its slot when no older
      // line of the bank waits, one cycle before the pool could pick it.
      assign rd_cand_valid[gb] = pool_pick_valid[gb] || (sp_alloc && sp_bank == gb);
      assign rd_cand_slot[gb*SLOT_W+:SLOT_W] = pool_pick_valid[gb]
          ? pool_pick_slot[gb*SLOT_W+:SLOT_W] : sp_free_slot;
    end
  endgenerate

  // HEAD ADDRESS AND RESPONSE SLOTS
  // The head address is the line address with the critical half in bit 5.
  always @(*) begin : slot_numbers
    integer b;
    integer s;
    integer g;
    reg hit;

    rd_head_addr = {(BANKS * CL2_PA_W) {1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      head_gid[b*GID_W+:GID_W] = gid_of(b[BANK_IDX_W-1:0], head_slot[b*SLOT_W+:SLOT_W]);
      rsp_gid[b*GID_W+:GID_W]  = gid_of(b[BANK_IDX_W-1:0], bank_rspd_txn[b*CL2_TXN_W+:SLOT_W]);
      for (s = 0; s < SLOTS_PER_BANK; s = s + 1) begin
        g = b * SLOTS_PER_BANK + s;
        hit = head_slot[b*SLOT_W+:SLOT_W] == s[SLOT_W-1:0];
        rd_head_addr[b*CL2_PA_W+:CL2_PA_W] = rd_head_addr[b*CL2_PA_W+:CL2_PA_W] | ({
          rs_line[g*CL2_LA_W+:CL2_LA_W], rs_crit[g], {(CL2_OFFSET_W - 1) {1'b0}}
        } & {CL2_PA_W{hit}});
      end
    end
  end

  // SLOT STATE
  // A slot freed by the sequencer can be allocated again in the next cycle.
  // Its old row is read in the cycle after the free, long before a new line
  // can come back from a bank.
  always @(posedge clk or negedge rst_n) begin : slot_control
    integer b;
    integer s;
    integer g;

    if (!rst_n) begin
      rs_issued     <= {SLOTS{1'b0}};
      rs_arrived    <= {(2 * SLOTS) {1'b0}};
      rs_next_valid <= {SLOTS{1'b0}};
    end else begin
      for (g = 0; g < SLOTS; g = g + 1) begin
        if (sp_alloc && sp_onehot[g]) begin
          rs_issued[g]       <= 1'b0;
          rs_arrived[g*2+:2] <= 2'b00;
          rs_next_valid[g]   <= 1'b0;
        end
        if (sp_alloc && !sp_first && prev_onehot[g]) begin
          rs_next_valid[g] <= 1'b1;
        end
      end
      for (b = 0; b < BANKS; b = b + 1) begin
        for (s = 0; s < SLOTS_PER_BANK; s = s + 1) begin
          g = b * SLOTS_PER_BANK + s;
          if (rd_issue[b] && head_slot[b*SLOT_W+:SLOT_W] == s[SLOT_W-1:0]) begin
            rs_issued[g] <= 1'b1;
          end
          if (xbar_rspd_valid[b] && bank_rspd_txn[b*CL2_TXN_W+:SLOT_W] == s[SLOT_W-1:0]) begin
            if (bank_rspd_half[b]) begin
              rs_arrived[g*2+1] <= 1'b1;
            end else begin
              rs_arrived[g*2] <= 1'b1;
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin : slot_payload
    integer b;
    integer s;
    integer g;

    for (g = 0; g < SLOTS; g = g + 1) begin
      if (sp_alloc && sp_onehot[g]) begin
        rs_line[g*CL2_LA_W+:CL2_LA_W] <= sp_la;
        rs_crit[g] <= sp_first && sp_crit;
      end
      if (sp_alloc && !sp_first && prev_onehot[g]) begin
        rs_next[g*GID_W+:GID_W] <= sp_gid;
      end
    end
    for (b = 0; b < BANKS; b = b + 1) begin
      for (s = 0; s < SLOTS_PER_BANK; s = s + 1) begin
        g = b * SLOTS_PER_BANK + s;
        if (xbar_rspd_valid[b] && bank_rspd_txn[b*CL2_TXN_W+:SLOT_W] == s[SLOT_W-1:0]) begin
          if (bank_rspd_half[b]) begin
            rs_status[(g*2+1)*CL2_STATUS_W+:CL2_STATUS_W] <=
                bank_rspd_status[b*CL2_STATUS_W+:CL2_STATUS_W];
          end else begin
            rs_status[g*2*CL2_STATUS_W+:CL2_STATUS_W] <=
                bank_rspd_status[b*CL2_STATUS_W+:CL2_STATUS_W];
          end
        end
      end
    end
  end

  // READ BUFFER
  // One array per bank, so every bank can deliver a beat in every cycle.
  // Row {slot, half}.
  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_buffer
      cl2_ram_1r1w #(
          .DEPTH(ROWS),
          .WIDTH(CL2_BEAT_W)
      ) u_buffer (
          .clk  (clk),
          .re   (ram_re[gb]),
          .raddr(ram_raddr),
          .rdata(ram_rdata[gb*CL2_BEAT_W+:CL2_BEAT_W]),
          .we   (xbar_rspd_valid[gb]),
          .waddr({bank_rspd_txn[gb*CL2_TXN_W+:SLOT_W], bank_rspd_half[gb]}),
          .wdata(bank_rspd_data[gb*CL2_BEAT_W+:CL2_BEAT_W])
      );
    end
  endgenerate

  // NEXT BEAT OF EVERY BURST
  generate
    for (gk = 0; gk < BURSTS; gk = gk + 1) begin : g_step
      cl2_io_step u_step (
          .beat_addr(rb_next[gk*OFFSET_W+:OFFSET_W]),
          .beat_size(rb_size[gk*AXI_SIZE_W+:AXI_SIZE_W]),
          .beat_mask(rb_mask[gk*OFFSET_W+:OFFSET_W]),
          .next_addr(rb_step[gk*OFFSET_W+:OFFSET_W])
      );
    end
  endgenerate

  // BEAT READINESS
  // Every burst keeps the arrival bits of its head slot and the slot of the
  // line after it, so readiness needs no lookup into the slot tables. The
  // last beat of a line also waits until the line after it has a slot.
  always @(*) begin : readiness
    integer k;

    for (k = 0; k < BURSTS; k = k + 1) begin
      beat_ready[k] = rb_valid[k] && !rb_pred_valid[k] && (rb_err[k] || (rb_head_valid[k]
          && rb_arrived[k*2+rb_half[k]]
          && (!rb_line_end[k] || rb_last[k] || rb_head2_valid[k])));
      beat_frees[k] = !rb_err[k] && (rb_line_end[k] || rb_last[k]);
      advance[k] = !rb_err[k] && rb_line_end[k] && !rb_last[k];
    end
  end

  // BURST SELECTION
  // The burst that sent the last beat keeps the channel while it is ready,
  // so bursts of different IDs interleave only when one has to wait.
  // Otherwise the lowest ready burst is taken.
  always @(*) begin : selection
    integer k;
    integer span;

    in_flight = {1'b0, r_count} + {{R_COUNT_W{1'b0}}, beat_valid_s1}
        + {{R_COUNT_W{1'b0}}, beat_valid_s2};
    credit_ok = in_flight < {1'b0, R_FULL};

    ready_before = beat_ready << 1;
    for (span = 1; span < BURSTS; span = span * 2) begin
      ready_before = ready_before | (ready_before << span);
    end
    lowest_ready = beat_ready & ~ready_before;
    sel_onehot = ((beat_ready & sel_q) != {BURSTS{1'b0}}) ? sel_q : lowest_ready;
    sent = sel_onehot & {BURSTS{beat_ready != {BURSTS{1'b0}} && credit_ok}};

    sel = {BURST_W{1'b0}};
    for (k = 0; k < BURSTS; k = k + 1) begin
      sel = sel | (k[BURST_W-1:0] & {BURST_W{sel_onehot[k]}});
    end
    retire = sent & rb_last;
  end

  assign go = beat_ready != {BURSTS{1'b0}} && credit_ok;

  always @(*) begin : selected_burst
    integer k;

    sel_head    = {GID_W{1'b0}};
    sel_head2   = {GID_W{1'b0}};
    sel_id      = {CL2_IO_ID_W{1'b0}};
    sel_half    = 1'b0;
    sel_err     = 1'b0;
    sel_last    = 1'b0;
    sel_frees   = 1'b0;
    sel_advance = 1'b0;
    for (k = 0; k < BURSTS; k = k + 1) begin
      sel_head = sel_head | (rb_head[k*GID_W+:GID_W] & {GID_W{sel_onehot[k]}});
      sel_head2 = sel_head2 | (rb_head2[k*GID_W+:GID_W] & {GID_W{sel_onehot[k]}});
      sel_id = sel_id | (rb_id[k*CL2_IO_ID_W+:CL2_IO_ID_W] & {CL2_IO_ID_W{sel_onehot[k]}});
      sel_half = sel_half | (rb_half[k] & sel_onehot[k]);
      sel_err = sel_err | (rb_err[k] & sel_onehot[k]);
      sel_last = sel_last | (rb_last[k] & sel_onehot[k]);
      sel_frees = sel_frees | (beat_frees[k] & sel_onehot[k]);
      sel_advance = sel_advance | (advance[k] & sel_onehot[k]);
    end
  end

  assign pred_retires = (pred_match & retire) != {BURSTS{1'b0}};
  assign sel_bank = bank_of_gid(sel_head);
  assign ram_raddr = {sel_head[SLOT_W-1:0], sel_half};

  always @(*) begin : read_enables
    integer b;
    integer g;

    for (b = 0; b < BANKS; b = b + 1) begin
      ram_re[b] = go && !sel_err && sel_bank == b[BANK_IDX_W-1:0];
    end
    for (g = 0; g < SLOTS; g = g + 1) begin
      pool_free[g] = go && sel_frees && sel_head == g[GID_W-1:0];
    end
  end

  // HEAD ARRIVALS
  // A bank answers at most one half per cycle, so every burst compares the
  // answering slot of each bank with its head and the line after it.
  always @(*) begin : head_arrivals
    integer k;
    integer b;
    integer h;

    head_in  = {(2 * BURSTS) {1'b0}};
    head2_in = {(2 * BURSTS) {1'b0}};
    for (k = 0; k < BURSTS; k = k + 1) begin
      for (b = 0; b < BANKS; b = b + 1) begin
        for (h = 0; h < 2; h = h + 1) begin
          if (xbar_rspd_valid[b] && bank_rspd_half[b] == h[0]) begin
            if (rsp_gid[b*GID_W+:GID_W] == rb_head[k*GID_W+:GID_W]) begin
              head_in[k*2+h] = 1'b1;
            end
            if (rsp_gid[b*GID_W+:GID_W] == rb_head2[k*GID_W+:GID_W]) begin
              head2_in[k*2+h] = 1'b1;
            end
          end
        end
      end
    end
  end

  // LINE AFTER THE HEAD
  // The splitter links a new line to the line before it. When that line is
  // the head of its burst, after this cycle's move, the new slot becomes the
  // line after the head. A head that moves on fetches the link of its new
  // slot in the next cycle, and until then its line end waits.
  always @(*) begin : head_links
    integer k;
    integer b;
    integer h;

    split_head  = {GID_W{1'b0}};
    split_head2 = {GID_W{1'b0}};
    for (k = 0; k < BURSTS; k = k + 1) begin
      split_head = split_head | (rb_head[k*GID_W+:GID_W] & {GID_W{sp_burst_onehot[k]}});
      split_head2 = split_head2 | (rb_head2[k*GID_W+:GID_W] & {GID_W{sp_burst_onehot[k]}});
    end
    for (k = 0; k < BURSTS; k = k + 1) begin
      link[k] = sp_alloc && !sp_first && sp_burst_onehot[k]
          && sp_prev == (advance[k] && sent[k] ? split_head2 : split_head);
    end

    refresh_valid = 1'b0;
    refresh_slot  = {GID_W{1'b0}};
    for (k = 0; k < SLOTS; k = k + 1) begin
      if (refresh_from_q == k[GID_W-1:0]) begin
        refresh_valid = rs_next_valid[k];
        refresh_slot  = rs_next[k*GID_W+:GID_W];
      end
    end
    refresh_arrived = {rs_arrived[{refresh_slot, 1'b1}], rs_arrived[{refresh_slot, 1'b0}]};
    for (b = 0; b < BANKS; b = b + 1) begin
      for (h = 0; h < 2; h = h + 1) begin
        if (xbar_rspd_valid[b] && bank_rspd_half[b] == h[0]
            && rsp_gid[b*GID_W+:GID_W] == refresh_slot) begin
          refresh_arrived[h] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refresh_q <= 1'b0;
    end else begin
      refresh_q <= go && sel_advance;
    end
  end

  always @(posedge clk) begin
    if (go) begin
      refresh_onehot_q <= sel_onehot & {BURSTS{sel_advance}};
      refresh_from_q   <= sel_head2;
    end
  end

  // BURST STATE
  always @(posedge clk or negedge rst_n) begin : burst_control
    integer k;

    if (!rst_n) begin
      rb_valid       <= {BURSTS{1'b0}};
      rb_err         <= {BURSTS{1'b0}};
      rb_tail        <= {BURSTS{1'b0}};
      rb_pred_valid  <= {BURSTS{1'b0}};
      rb_head_valid  <= {BURSTS{1'b0}};
      rb_head2_valid <= {BURSTS{1'b0}};
      rb_left        <= {(BURSTS * AXI_LEN_W) {1'b0}};
      rb_last        <= {BURSTS{1'b0}};
      sel_q          <= {BURSTS{1'b0}};
    end else begin
      for (k = 0; k < BURSTS; k = k + 1) begin
        if (rb_pred_valid[k] && go && sel_last && sel == rb_pred[k*BURST_W+:BURST_W]) begin
          rb_pred_valid[k] <= 1'b0;
        end
        if (ar_take && pred_match[k]) begin
          rb_tail[k] <= 1'b0;
        end
        if (sent[k]) begin
          rb_left[k*AXI_LEN_W+:AXI_LEN_W] <= rb_left[k*AXI_LEN_W+:AXI_LEN_W] - 1'b1;
          rb_last[k] <= rb_left[k*AXI_LEN_W+:AXI_LEN_W] == {{(AXI_LEN_W - 1) {1'b0}}, 1'b1};
        end
        if (retire[k]) begin
          rb_valid[k] <= 1'b0;
        end
        if (link[k]) begin
          rb_head2_valid[k] <= 1'b1;
        end else if (sent[k] && advance[k]) begin
          rb_head2_valid[k] <= 1'b0;
        end else if (refresh_q && refresh_onehot_q[k]) begin
          rb_head2_valid[k] <= refresh_valid;
        end
        if (sp_alloc && sp_first && sp_burst_onehot[k]) begin
          rb_head_valid[k]  <= 1'b1;
          rb_head2_valid[k] <= 1'b0;
        end
        if (ar_take && new_onehot[k]) begin
          rb_valid[k]                     <= 1'b1;
          rb_err[k]                       <= ar_err;
          rb_tail[k]                      <= 1'b1;
          rb_pred_valid[k]                <= pred_found && !pred_retires;
          rb_head_valid[k]                <= 1'b0;
          rb_head2_valid[k]               <= 1'b0;
          rb_left[k*AXI_LEN_W+:AXI_LEN_W] <= ar_len;
          rb_last[k]                      <= ar_len == {AXI_LEN_W{1'b0}};
        end
      end
      if (go) begin
        sel_q <= sel_onehot;
      end
    end
  end

  always @(posedge clk) begin : burst_payload
    integer k;

    for (k = 0; k < BURSTS; k = k + 1) begin
      if (sent[k]) begin
        rb_half[k] <= rb_next[k*OFFSET_W+HALF_LSB];
        rb_line_end[k] <= rb_next[k*OFFSET_W+CL2_OFFSET_W+:LINE_IDX_W]
            != rb_step[k*OFFSET_W+CL2_OFFSET_W+:LINE_IDX_W];
        rb_next[k*OFFSET_W+:OFFSET_W] <= rb_step[k*OFFSET_W+:OFFSET_W];
      end

      // head slot and its arrivals
      if (sp_alloc && sp_first && sp_burst_onehot[k]) begin
        rb_head[k*GID_W+:GID_W] <= sp_gid;
        rb_arrived[k*2+:2] <= 2'b00;
      end else if (sent[k] && advance[k]) begin
        rb_head[k*GID_W+:GID_W] <= rb_head2[k*GID_W+:GID_W];
        rb_arrived[k*2+:2] <= rb_arrived2[k*2+:2] | head2_in[k*2+:2];
      end else begin
        rb_arrived[k*2+:2] <= rb_arrived[k*2+:2] | head_in[k*2+:2];
      end

      // line after the head
      if (link[k]) begin
        rb_head2[k*GID_W+:GID_W] <= sp_gid;
        rb_arrived2[k*2+:2] <= 2'b00;
      end else if (refresh_q && refresh_onehot_q[k]) begin
        rb_head2[k*GID_W+:GID_W] <= refresh_slot;
        rb_arrived2[k*2+:2] <= refresh_arrived;
      end else begin
        rb_arrived2[k*2+:2] <= rb_arrived2[k*2+:2] | head2_in[k*2+:2];
      end

      if (ar_take && new_onehot[k]) begin
        rb_id[k*CL2_IO_ID_W+:CL2_IO_ID_W] <= ar_id;
        rb_pred[k*BURST_W+:BURST_W]       <= pred_idx;
        rb_half[k]                        <= ar_addr[HALF_LSB];
        rb_line_end[k] <= ar_addr[OFFSET_W-1:CL2_OFFSET_W] != ar_next[OFFSET_W-1:CL2_OFFSET_W];
        rb_next[k*OFFSET_W+:OFFSET_W]     <= ar_next;
        rb_mask[k*OFFSET_W+:OFFSET_W]     <= ar_mask;
        rb_size[k*AXI_SIZE_W+:AXI_SIZE_W] <= ar_size_clamped;
      end
    end
  end

  // R PIPELINE
  // Selection in S0, buffer read and status lookup in S1, data in S2. Beats
  // are started only while the R queue has room for every beat in flight.
  // The slot read in S1 may have been freed in S0, but its status is only
  // rewritten when a new line arrives for it, long after.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= 1'b0;
      beat_valid_s2 <= 1'b0;
    end else begin
      beat_valid_s1 <= go;
      beat_valid_s2 <= beat_valid_s1;
    end
  end

  always @(*) begin : slot_status
    integer g;

    beat_status_s1 = {CL2_STATUS_W{1'b0}};
    for (g = 0; g < 2 * SLOTS; g = g + 1) begin
      beat_status_s1 = beat_status_s1 | (rs_status[g*CL2_STATUS_W+:CL2_STATUS_W]
          & {CL2_STATUS_W{{beat_slot_s1, beat_half_s1} == g[GID_W:0]}});
    end
  end

  always @(posedge clk) begin
    if (go) begin
      beat_err_s1  <= sel_err;
      beat_last_s1 <= sel_last;
      beat_bank_s1 <= sel_bank;
      beat_id_s1   <= sel_id;
      beat_slot_s1 <= sel_head;
      beat_half_s1 <= sel_half;
    end
    if (beat_valid_s1) begin
      beat_err_s2  <= beat_err_s1;
      beat_last_s2 <= beat_last_s1;
      beat_bank_s2 <= beat_bank_s1;
      beat_id_s2   <= beat_id_s1;
      beat_resp_s2 <= beat_err_s1 ? CL2_AXI_SLVERR : resp_of(beat_status_s1);
    end
  end

  // Error bursts read no line, so their beats carry zeros rather than stale
  // buffer contents.
  always @(*) begin : beat_data
    integer b;

    beat_data_s2 = {CL2_BEAT_W{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      beat_data_s2 = beat_data_s2 | (ram_rdata[b*CL2_BEAT_W+:CL2_BEAT_W]
          & {CL2_BEAT_W{!beat_err_s2 && beat_bank_s2 == b[BANK_IDX_W-1:0]}});
    end
  end

  cl2_fifo #(
      .DEPTH(R_DEPTH),
      .WIDTH(R_W)
  ) u_r_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_valid_s2),
      .in_ready (r_fifo_ready),
      .in_data  ({beat_id_s2, beat_resp_s2, beat_last_s2, beat_data_s2}),
      .out_valid(io_axi_rvalid),
      .out_ready(io_axi_rready),
      .out_data (r_fifo_out),
      .count    (r_count)
  );

  assign {io_axi_rid, io_axi_rresp, io_axi_rlast, io_axi_rdata} = r_fifo_out;

endmodule
