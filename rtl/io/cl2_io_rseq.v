// R sequencer of the I/O port: read bursts, ID order and the pick of the next R beat.
module cl2_io_rseq #(
    parameter integer BANKS  = 4,
    parameter integer SLOTS  = 64,
    parameter integer BURSTS = 64
) (
    clk,
    rst_n,
    ar_valid,
    ar_id,
    ar_addr,
    ar_len,
    ar_size,
    ar_burst,
    ar_pop,
    ar_take,
    ar_err,
    ar_mask,
    ar_lines,
    rb_new,
    sp_active,
    sp_first,
    sp_alloc,
    sp_done,
    sp_burst,
    sp_prev,
    sp_gid,
    rs_next_valid,
    rs_next,
    rs_arrived,
    xbar_rspd_valid,
    bank_rspd_half,
    rsp_gid,
    r_count,
    beat_valid_s1,
    beat_valid_s2,
    go,
    sel_err,
    sel_last,
    sel_bank,
    sel_id,
    sel_head,
    sel_half,
    ram_re,
    ram_raddr,
    release_valid,
    release_slot
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, each unit uses a few
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOTS_PER_BANK = SLOTS / BANKS;
  localparam integer SLOT_W = $clog2(SLOTS_PER_BANK);
  localparam integer GID_W = $clog2(SLOTS);
  localparam integer BANK_IDX_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam integer BURST_W = $clog2(BURSTS);
  localparam integer OFFSET_W = 12;
  localparam integer LINE_IDX_W = OFFSET_W - CL2_OFFSET_W;
  localparam integer LINES_W = 6;
  localparam integer ROW_W = SLOT_W + 1;
  localparam integer R_DEPTH = 4;
  localparam integer R_COUNT_W = 3;
  localparam integer AXI_LEN_W = 8;
  localparam integer AXI_SIZE_W = 3;
  localparam integer AXI_BURST_W = 2;
  localparam integer HALF_LSB = CL2_OFFSET_W - 1;
  localparam [R_COUNT_W-1:0] R_FULL = R_DEPTH[R_COUNT_W-1:0];

  input wire clk;
  input wire rst_n;

  // AR QUEUE HEAD
  input wire ar_valid;
  input wire [CL2_IO_ID_W-1:0] ar_id;
  input wire [CL2_PA_W-1:0] ar_addr;
  input wire [AXI_LEN_W-1:0] ar_len;
  input wire [AXI_SIZE_W-1:0] ar_size;
  input wire [AXI_BURST_W-1:0] ar_burst;
  output wire ar_pop;

  // NEW BURST
  output wire ar_take;
  output wire ar_err;
  output wire [OFFSET_W-1:0] ar_mask;
  output wire [LINES_W-1:0] ar_lines;
  output reg [BURST_W-1:0] rb_new;

  // SPLITTER
  input wire sp_active;
  input wire sp_first;
  input wire sp_alloc;
  input wire sp_done;
  input wire [BURST_W-1:0] sp_burst;
  input wire [GID_W-1:0] sp_prev;
  input wire [GID_W-1:0] sp_gid;

  // SLOT TABLE
  input wire [SLOTS-1:0] rs_next_valid;
  input wire [SLOTS*GID_W-1:0] rs_next;
  input wire [2*SLOTS-1:0] rs_arrived;

  // READ DATA FROM THE BANKS
  input wire [BANKS-1:0] xbar_rspd_valid;
  input wire [BANKS-1:0] bank_rspd_half;
  input wire [BANKS*GID_W-1:0] rsp_gid;

  // R QUEUE FILL
  input wire [R_COUNT_W-1:0] r_count;
  input wire beat_valid_s1;
  input wire beat_valid_s2;

  // SELECTED BEAT
  output wire go;
  output reg sel_err;
  output reg sel_last;
  output wire [BANK_IDX_W-1:0] sel_bank;
  output reg [CL2_IO_ID_W-1:0] sel_id;
  output reg [GID_W-1:0] sel_head;
  output reg sel_half;
  output reg [BANKS-1:0] ram_re;
  output wire [ROW_W-1:0] ram_raddr;
  output reg release_valid;  // a beat in S1 is the last one of its slot
  output reg [GID_W-1:0] release_slot;

  // BANK OF A SLOT NUMBER
  /* verilator lint_off UNUSEDSIGNAL */  // with one bank the bank bit is dropped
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

  // AR DECODE
  wire [AXI_SIZE_W-1:0] ar_size_clamped;
  wire [OFFSET_W-1:0] ar_next;
  reg rb_any_free;
  reg [BURSTS-1:0] free_before;  // a lower burst entry is free
  reg [BURSTS-1:0] pred_match;
  reg pred_found;
  reg [BURST_W-1:0] pred_idx;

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
  reg [BURSTS-1:0] retire;
  reg [BURSTS-1:0] new_onehot;
  reg [GID_W-1:0] sel_head2;
  reg sel_frees;
  reg sel_advance;
  reg [BURSTS-1:0] sp_burst_onehot;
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

  always @(*) begin : split_burst
    integer k;

    for (k = 0; k < BURSTS; k = k + 1) begin
      sp_burst_onehot[k] = sp_burst == k[BURST_W-1:0];
    end
  end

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

    for (b = 0; b < BANKS; b = b + 1) begin
      ram_re[b] = go && !sel_err && sel_bank == b[BANK_IDX_W-1:0];
    end
  end

  // SLOT RELEASE
  // The slot of a line's last beat is handed to the pools from S1, which
  // keeps the pick off the pools' busy flags. The pools can still give the
  // slot out again in S1, as they could after a release in S0.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid <= 1'b0;
    end else begin
      release_valid <= go && sel_frees;
    end
  end

  always @(posedge clk) begin
    if (go) begin
      release_slot <= sel_head;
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

endmodule
