// Control of the I/O write half: write bursts, line assembly, slot state and B order.
module cl2_io_wctl #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512,
    parameter integer SLOTS = 16
) (
    clk,
    rst_n,
    aw_valid,
    aw_id,
    aw_addr,
    aw_len,
    aw_size,
    aw_burst,
    aw_pop,
    w_valid,
    w_strb,
    w_pop,
    head_slot,
    wr_head,
    wr_issue,
    wr_cand_valid,
    wr_cand_slot,
    wr_head_addr,
    wr_head_burst,
    buf_write,
    buf_slot,
    buf_half,
    buf_strb,
    buf_close,
    buf_line_strb,
    xbar_rspc_valid,
    bank_rspc_status,
    bank_rspc_txn,
    io_axi_bvalid,
    io_axi_bready,
    io_axi_bid,
    io_axi_bresp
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
  localparam integer BURSTS = 8;
  localparam integer BURST_W = 3;
  localparam integer COUNT_W = 7;  // line operations of a burst in flight
  localparam integer OFFSET_W = 12;
  localparam integer PAGE_W = CL2_PA_W - OFFSET_W;
  localparam integer LINE_IDX_W = OFFSET_W - CL2_OFFSET_W;
  localparam integer LANES = CL2_BEAT_BYTES;
  localparam integer LANE_W = 5;
  localparam integer AXI_LEN_W = 8;
  localparam integer AXI_SIZE_W = 3;
  localparam integer AXI_BURST_W = 2;
  localparam integer AXI_RESP_W = 2;
  localparam integer HALF_LSB = CL2_OFFSET_W - 1;
  localparam integer B_COUNT_W = 4;

  input wire clk;
  input wire rst_n;

  // AW QUEUE HEAD
  input wire aw_valid;
  input wire [CL2_IO_ID_W-1:0] aw_id;
  input wire [CL2_PA_W-1:0] aw_addr;
  input wire [AXI_LEN_W-1:0] aw_len;
  input wire [AXI_SIZE_W-1:0] aw_size;
  input wire [AXI_BURST_W-1:0] aw_burst;
  output wire aw_pop;

  // W QUEUE HEAD
  input wire w_valid;
  input wire [LANES-1:0] w_strb;
  output wire w_pop;

  // HEADS
  input wire [BANKS*SLOT_W-1:0] head_slot;
  input wire [BANKS-1:0] wr_head;  // the head of the bank is a write
  input wire [BANKS-1:0] wr_issue;  // the write head of the bank is granted
  output wire [BANKS-1:0] wr_cand_valid;
  output wire [BANKS*SLOT_W-1:0] wr_cand_slot;
  output reg [BANKS*CL2_PA_W-1:0] wr_head_addr;
  output reg [BANKS*BURST_W-1:0] wr_head_burst;

  // SLOT BUFFER WRITES
  output wire buf_write;  // strobed bytes of the beat into buf_slot
  output wire [GID_W-1:0] buf_slot;
  output wire buf_half;
  output wire [LANES-1:0] buf_strb;
  output wire buf_close;  // last beat of the line in buf_slot
  output wire [CL2_STRB_W-1:0] buf_line_strb;

  // WRITE COMPLETIONS FROM THE BANKS
  input wire [BANKS-1:0] xbar_rspc_valid;
  input wire [BANKS*CL2_STATUS_W-1:0] bank_rspc_status;
  input wire [BANKS*CL2_TXN_W-1:0] bank_rspc_txn;

  // B CHANNEL
  output wire io_axi_bvalid;
  input wire io_axi_bready;
  output reg [CL2_IO_ID_W-1:0] io_axi_bid;
  output reg [AXI_RESP_W-1:0] io_axi_bresp;

  // SLOT NUMBER FROM BANK AND SLOT IN BANK
  /* verilator lint_off UNUSEDSIGNAL */  // with one bank the bank bit is dropped
  function automatic [GID_W-1:0] gid_of;
    input [BANK_IDX_W-1:0] bank;
    input [SLOT_W-1:0] slot;
    reg [BANK_IDX_W+SLOT_W-1:0] number;
    begin
      number = {bank, slot};
      gid_of = number[GID_W-1:0];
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

  // WRITE BURSTS
  reg [BURSTS-1:0] wb_valid;  // from the first W beat to the B handshake
  reg [BURSTS-1:0] wb_tail;
  reg [BURSTS-1:0] wb_pred_valid;  // an older burst of the ID is not complete
  reg [BURSTS*BURST_W-1:0] wb_pred;
  reg [BURSTS-1:0] wb_data_done;
  reg [BURSTS-1:0] wb_done;  // complete, B queued
  reg [BURSTS*COUNT_W-1:0] wb_count;
  reg [BURSTS*AXI_RESP_W-1:0] wb_resp;  // worst response so far
  reg [BURSTS*CL2_IO_ID_W-1:0] wb_id;

  // WRITE SLOTS
  /* verilator lint_off UNUSEDSIGNAL */  // a ready slot is busy, checked by the bound assertions
  wire [SLOTS-1:0] ws_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [SLOTS-1:0] ws_ready;  // line closed, waiting for its head
  reg [SLOTS*BURST_W-1:0] ws_burst;
  reg [SLOTS*CL2_LA_W-1:0] ws_line;

  // ASSEMBLER
  reg as_active;
  reg as_err;
  reg as_open;  // the current line holds a slot
  reg [BURST_W-1:0] as_burst;
  reg [PAGE_W-1:0] as_page;
  reg [OFFSET_W-1:0] as_cur;
  reg [OFFSET_W-1:0] as_next;
  reg [OFFSET_W-1:0] as_mask;
  reg [AXI_SIZE_W-1:0] as_size;
  reg [AXI_LEN_W-1:0] as_left;  // beats after the current one
  reg [GID_W-1:0] as_slot;
  reg [CL2_STRB_W-1:0] as_strb;
  wire [OFFSET_W-1:0] as_step;

  wire [CL2_LA_W-1:0] as_la;
  /* verilator lint_off UNUSEDSIGNAL */  // bank numbers above BANKS are zero
  wire [CL2_BANK_ID_W-1:0] as_bank_id;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BANK_IDX_W-1:0] as_bank;
  wire as_half;
  wire as_last;
  wire as_line_end;
  reg [LANES-1:0] lane_mask;
  reg [LANE_W:0] lane_end;
  wire [LANES-1:0] beat_strb;
  wire need_slot;
  wire w_take;
  wire write_beat;
  wire close;
  wire [GID_W-1:0] beat_slot;
  wire [CL2_STRB_W-1:0] line_strb;
  reg [SLOT_W-1:0] as_free_slot;
  reg [SLOTS-1:0] beat_onehot;

  /* verilator lint_off UNUSEDSIGNAL */  // checked by the bound assertions
  reg [BANKS*GID_W-1:0] head_gid;
  /* verilator lint_on UNUSEDSIGNAL */

  // POOLS
  wire [BANKS-1:0] pool_free_any;
  wire [BANKS*SLOT_W-1:0] pool_free_slot;
  reg [SLOTS-1:0] pool_free;
  reg [SLOTS-1:0] pool_eligible;

  // AW DECODE
  wire aw_err;
  wire [AXI_SIZE_W-1:0] aw_size_clamped;
  wire [OFFSET_W-1:0] aw_mask;
  /* verilator lint_off UNUSEDSIGNAL */  // the assembler ends lines by address
  wire [LINE_IDX_W-1:0] aw_lines;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [OFFSET_W-1:0] aw_next;
  reg wb_any_free;
  reg [BURST_W-1:0] wb_new;
  reg [BURSTS-1:0] pred_match;
  reg pred_found;
  reg [BURST_W-1:0] pred_idx;
  wire aw_take;

  // COMPLETION
  reg [BURSTS-1:0] complete_ready;
  reg [BURSTS-1:0] complete;
  reg [BURST_W-1:0] complete_idx;
  reg [BURSTS*COUNT_W-1:0] count_down;
  reg [BURSTS*AXI_RESP_W-1:0] resp_in;
  wire [BURST_W-1:0] b_burst;
  reg [BURSTS-1:0] b_onehot;
  reg [BURSTS-1:0] new_onehot;
  reg [BURSTS-1:0] as_burst_onehot;
  /* verilator lint_off UNUSEDSIGNAL */  // checked by the bound assertions
  wire b_fifo_ready;
  wire [B_COUNT_W-1:0] b_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire b_fire;

  genvar gb;

  // AW DECODE
  cl2_io_decode u_decode (
      .axi_addr   (aw_addr[OFFSET_W-1:0]),
      .axi_len    (aw_len),
      .axi_size   (aw_size),
      .axi_burst  (aw_burst),
      .burst_err  (aw_err),
      .burst_size (aw_size_clamped),
      .burst_mask (aw_mask),
      .burst_lines(aw_lines)
  );

  cl2_io_step u_aw_step (
      .beat_addr(aw_addr[OFFSET_W-1:0]),
      .beat_size(aw_size_clamped),
      .beat_mask(aw_mask),
      .next_addr(aw_next)
  );

  cl2_io_step u_as_step (
      .beat_addr(as_next),
      .beat_size(as_size),
      .beat_mask(as_mask),
      .next_addr(as_step)
  );

  // BURST ALLOCATION AND ID ORDER
  // A burst is allocated when the assembler starts it, which is AW order.
  // It waits for the youngest older burst of its ID that is not complete.
  always @(*) begin : burst_alloc
    integer k;

    wb_any_free = 1'b0;
    wb_new      = {BURST_W{1'b0}};
    for (k = BURSTS - 1; k >= 0; k = k - 1) begin
      if (!wb_valid[k]) begin
        wb_any_free = 1'b1;
        wb_new      = k[BURST_W-1:0];
      end
    end

    pred_found = 1'b0;
    pred_idx   = {BURST_W{1'b0}};
    for (k = 0; k < BURSTS; k = k + 1) begin
      pred_match[k] = wb_valid[k] && !wb_done[k] && !complete[k] && wb_tail[k]
          && wb_id[k*CL2_IO_ID_W+:CL2_IO_ID_W] == aw_id;
      if (pred_match[k]) begin
        pred_found = 1'b1;
        pred_idx   = k[BURST_W-1:0];
      end
    end
  end

  assign aw_take = aw_valid && wb_any_free && (!as_active || (w_take && as_last));
  assign aw_pop  = aw_take;

  // BEAT LANES
  // Strobes outside the lanes of the beat are dropped.
  always @(*) begin : lanes
    integer i;
    reg [LANE_W-1:0] size_mask;

    size_mask = ~({LANE_W{1'b1}} << as_size);
    lane_end  = {1'b0, as_cur[LANE_W-1:0] & ~size_mask} + {1'b0, size_mask} + 1'b1;
    for (i = 0; i < LANES; i = i + 1) begin
      lane_mask[i] = i[LANE_W:0] >= {1'b0, as_cur[LANE_W-1:0]} && i[LANE_W:0] < lane_end;
    end
  end

  // ASSEMBLER
  // Beats are written into the slot of their line. A line takes a slot at
  // its first strobed byte and is closed at its last beat, so a line without
  // strobes makes no operation.
  assign as_la = {as_page, as_cur[OFFSET_W-1:CL2_OFFSET_W]};
  assign as_bank_id = cl2_bank_of(as_la);
  assign as_bank = as_bank_id[BANK_IDX_W-1:0];
  assign as_half = as_cur[HALF_LSB];
  assign as_last = as_left == {AXI_LEN_W{1'b0}};
  assign as_line_end = as_last
      || as_cur[OFFSET_W-1:CL2_OFFSET_W] != as_next[OFFSET_W-1:CL2_OFFSET_W];
  assign beat_strb = w_strb & lane_mask;
  assign need_slot = !as_err && !as_open && beat_strb != {LANES{1'b0}};
  assign w_take = as_active && w_valid && (!need_slot || pool_free_any[as_bank]);
  assign w_pop = w_take;
  assign write_beat = w_take && !as_err && (as_open || need_slot);
  assign close = write_beat && as_line_end;
  assign beat_slot = as_open ? as_slot : gid_of(as_bank, as_free_slot);
  assign line_strb = (as_open ? as_strb : {CL2_STRB_W{1'b0}})
      | (as_half ? {beat_strb, {LANES{1'b0}}} : {{LANES{1'b0}}, beat_strb});

  always @(*) begin : free_slot_select
    integer b;

    as_free_slot = {SLOT_W{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      as_free_slot = as_free_slot
          | (pool_free_slot[b*SLOT_W+:SLOT_W] & {SLOT_W{as_bank == b[BANK_IDX_W-1:0]}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      as_active <= 1'b0;
      as_open   <= 1'b0;
      as_err    <= 1'b0;
      as_left   <= {AXI_LEN_W{1'b0}};
    end else begin
      if (w_take) begin
        as_open <= write_beat && !as_line_end;
        as_left <= as_left - 1'b1;
        if (as_last) begin
          as_active <= 1'b0;
        end
      end
      if (aw_take) begin
        as_active <= 1'b1;
        as_open   <= 1'b0;
        as_err    <= aw_err;
        as_left   <= aw_len;
      end
    end
  end

  always @(posedge clk) begin
    if (w_take) begin
      as_cur  <= as_next;
      as_next <= as_step;
      as_slot <= beat_slot;
      as_strb <= line_strb;
    end
    if (aw_take) begin
      as_burst <= wb_new;
      as_page  <= aw_addr[CL2_PA_W-1:OFFSET_W];
      as_cur   <= aw_addr[OFFSET_W-1:0];
      as_next  <= aw_next;
      as_mask  <= aw_mask;
      as_size  <= aw_size_clamped;
    end
  end

  // SLOT POOLS
  // The head slot is left out of the pick whether or not it is granted,
  // which keeps xbar_req_grant off the age matrices.
  always @(*) begin : pool_masks
    integer b;
    integer s;
    integer g;

    for (b = 0; b < BANKS; b = b + 1) begin
      for (s = 0; s < SLOTS_PER_BANK; s = s + 1) begin
        g = b * SLOTS_PER_BANK + s;
        pool_eligible[g] = ws_ready[g] && !wb_pred_valid[ws_burst[g*BURST_W+:BURST_W]]
            && !(wr_head[b] && head_slot[b*SLOT_W+:SLOT_W] == s[SLOT_W-1:0]);
        pool_free[g] = wr_issue[b] && head_slot[b*SLOT_W+:SLOT_W] == s[SLOT_W-1:0];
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
          .alloc_valid(w_take && need_slot && as_bank == gb),
          .free_mask  (pool_free[gb*SLOTS_PER_BANK+:SLOTS_PER_BANK]),
          .reuse_valid(1'b0),
          .reuse_slot ({SLOT_W{1'b0}}),
          .eligible   (pool_eligible[gb*SLOTS_PER_BANK+:SLOTS_PER_BANK]),
          .slot_busy  (ws_busy[gb*SLOTS_PER_BANK+:SLOTS_PER_BANK]),
          .free_any   (pool_free_any[gb]),
          .free_slot  (pool_free_slot[gb*SLOT_W+:SLOT_W]),
          .pick_valid (wr_cand_valid[gb]),
          .pick_slot  (wr_cand_slot[gb*SLOT_W+:SLOT_W])
      );
    end
  endgenerate

  always @(*) begin : slot_decode
    integer g;

    for (g = 0; g < SLOTS; g = g + 1) begin
      beat_onehot[g] = beat_slot == g[GID_W-1:0];
    end
  end

  // SLOT STATE
  // A granted slot is free from the next cycle. The crossbar has taken its
  // data in the grant cycle.
  always @(posedge clk or negedge rst_n) begin : slot_control
    integer g;

    if (!rst_n) begin
      ws_ready <= {SLOTS{1'b0}};
    end else begin
      for (g = 0; g < SLOTS; g = g + 1) begin
        if (pool_free[g]) begin
          ws_ready[g] <= 1'b0;
        end
        if (close && beat_onehot[g]) begin
          ws_ready[g] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin : slot_payload
    integer g;

    for (g = 0; g < SLOTS; g = g + 1) begin
      if (w_take && need_slot && beat_onehot[g]) begin
        ws_burst[g*BURST_W+:BURST_W]  <= as_burst;
        ws_line[g*CL2_LA_W+:CL2_LA_W] <= as_la;
      end
    end
  end

  // SLOT BUFFER WRITES
  // The buffer holds line data and strobes. Slot state stays here.
  assign buf_write     = write_beat;
  assign buf_slot      = beat_slot;
  assign buf_half      = as_half;
  assign buf_strb      = beat_strb;
  assign buf_close     = close;
  assign buf_line_strb = line_strb;

  // HEAD PAYLOAD
  // The head of a bank is one of the slots of that bank.
  always @(*) begin : head_payload
    integer b;
    integer s;
    integer g;
    reg hit;

    wr_head_addr  = {(BANKS * CL2_PA_W) {1'b0}};
    wr_head_burst = {(BANKS * BURST_W) {1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      head_gid[b*GID_W+:GID_W] = gid_of(b[BANK_IDX_W-1:0], head_slot[b*SLOT_W+:SLOT_W]);
      for (s = 0; s < SLOTS_PER_BANK; s = s + 1) begin
        g = b * SLOTS_PER_BANK + s;
        hit = head_slot[b*SLOT_W+:SLOT_W] == s[SLOT_W-1:0];
        wr_head_addr[b*CL2_PA_W+:CL2_PA_W] = wr_head_addr[b*CL2_PA_W+:CL2_PA_W]
            | ({ws_line[g*CL2_LA_W+:CL2_LA_W], {CL2_OFFSET_W{1'b0}}} & {CL2_PA_W{hit}});
        wr_head_burst[b*BURST_W+:BURST_W] = wr_head_burst[b*BURST_W+:BURST_W]
            | (ws_burst[g*BURST_W+:BURST_W] & {BURST_W{hit}});
      end
    end
  end

  // COMPLETIONS
  // Up to one IO_DONE per bank and cycle. The transaction ID is the burst.
  always @(*) begin : completions
    integer b;
    integer k;

    count_down = {(BURSTS * COUNT_W) {1'b0}};
    resp_in    = {(BURSTS * AXI_RESP_W) {1'b0}};
    for (k = 0; k < BURSTS; k = k + 1) begin
      for (b = 0; b < BANKS; b = b + 1) begin
        if (xbar_rspc_valid[b] && bank_rspc_txn[b*CL2_TXN_W+:BURST_W] == k[BURST_W-1:0]) begin
          count_down[k*COUNT_W+:COUNT_W] = count_down[k*COUNT_W+:COUNT_W] + 1'b1;
          resp_in[k*AXI_RESP_W+:AXI_RESP_W] = resp_in[k*AXI_RESP_W+:AXI_RESP_W] |
              resp_of(bank_rspc_status[b*CL2_STATUS_W+:CL2_STATUS_W]);
        end
      end
    end
  end

  // BURST COMPLETION
  // A burst is complete when its last beat is in, every operation is done
  // and the older burst of its ID is complete. One burst completes per cycle
  // and queues its B, so B order within an ID is completion order.
  always @(*) begin : completion
    integer k;

    complete = {BURSTS{1'b0}};
    complete_idx = {BURST_W{1'b0}};
    for (k = 0; k < BURSTS; k = k + 1) begin
      complete_ready[k] = wb_valid[k] && !wb_done[k] && wb_data_done[k] && !wb_pred_valid[k]
          && wb_count[k*COUNT_W+:COUNT_W] == {COUNT_W{1'b0}};
    end
    for (k = BURSTS - 1; k >= 0; k = k - 1) begin
      if (complete_ready[k]) begin
        complete_idx = k[BURST_W-1:0];
      end
    end
    for (k = 0; k < BURSTS; k = k + 1) begin
      complete[k] = complete_ready != {BURSTS{1'b0}} && complete_idx == k[BURST_W-1:0];
    end
  end

  always @(*) begin : burst_decode
    integer k;

    for (k = 0; k < BURSTS; k = k + 1) begin
      new_onehot[k] = wb_new == k[BURST_W-1:0];
      as_burst_onehot[k] = as_burst == k[BURST_W-1:0];
      b_onehot[k] = b_burst == k[BURST_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin : burst_control
    integer k;

    if (!rst_n) begin
      wb_valid      <= {BURSTS{1'b0}};
      wb_tail       <= {BURSTS{1'b0}};
      wb_pred_valid <= {BURSTS{1'b0}};
      wb_data_done  <= {BURSTS{1'b0}};
      wb_done       <= {BURSTS{1'b0}};
      wb_count      <= {(BURSTS * COUNT_W) {1'b0}};
      wb_resp       <= {(BURSTS * AXI_RESP_W) {1'b0}};
    end else begin
      for (k = 0; k < BURSTS; k = k + 1) begin
        wb_count[k*COUNT_W+:COUNT_W] <= wb_count[k*COUNT_W+:COUNT_W]
            + {{(COUNT_W - 1) {1'b0}}, close && as_burst_onehot[k]}
            - count_down[k*COUNT_W+:COUNT_W];
        wb_resp[k*AXI_RESP_W+:AXI_RESP_W] <= wb_resp[k*AXI_RESP_W+:AXI_RESP_W]
            | resp_in[k*AXI_RESP_W+:AXI_RESP_W];
        if (wb_pred_valid[k] && complete[wb_pred[k*BURST_W+:BURST_W]]) begin
          wb_pred_valid[k] <= 1'b0;
        end
        if (aw_take && pred_match[k]) begin
          wb_tail[k] <= 1'b0;
        end
        if (complete[k]) begin
          wb_done[k] <= 1'b1;
        end
        if (w_take && as_last && as_burst_onehot[k]) begin
          wb_data_done[k] <= 1'b1;
        end
        if (b_fire && b_onehot[k]) begin
          wb_valid[k] <= 1'b0;
        end
        if (aw_take && new_onehot[k]) begin
          wb_valid[k]                       <= 1'b1;
          wb_tail[k]                        <= 1'b1;
          wb_pred_valid[k]                  <= pred_found;
          wb_data_done[k]                   <= 1'b0;
          wb_done[k]                        <= 1'b0;
          wb_count[k*COUNT_W+:COUNT_W]      <= {COUNT_W{1'b0}};
          wb_resp[k*AXI_RESP_W+:AXI_RESP_W] <= aw_err ? CL2_AXI_SLVERR : CL2_AXI_OKAY;
        end
      end
    end
  end

  always @(posedge clk) begin : burst_payload
    integer k;

    for (k = 0; k < BURSTS; k = k + 1) begin
      if (aw_take && new_onehot[k]) begin
        wb_id[k*CL2_IO_ID_W+:CL2_IO_ID_W] <= aw_id;
        wb_pred[k*BURST_W+:BURST_W]       <= pred_idx;
      end
    end
  end

  // B QUEUE
  // One entry per burst, so it never fills.
  cl2_fifo #(
      .DEPTH(BURSTS),
      .WIDTH(BURST_W)
  ) u_b_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (complete_ready != {BURSTS{1'b0}}),
      .in_ready (b_fifo_ready),
      .in_data  (complete_idx),
      .out_valid(io_axi_bvalid),
      .out_ready(io_axi_bready),
      .out_data (b_burst),
      .count    (b_count)
  );

  assign b_fire = io_axi_bvalid && io_axi_bready;

  always @(*) begin : b_payload
    integer k;

    io_axi_bid   = {CL2_IO_ID_W{1'b0}};
    io_axi_bresp = {AXI_RESP_W{1'b0}};
    for (k = 0; k < BURSTS; k = k + 1) begin
      io_axi_bid = io_axi_bid | (wb_id[k*CL2_IO_ID_W+:CL2_IO_ID_W] & {CL2_IO_ID_W{b_onehot[k]}});
      io_axi_bresp = io_axi_bresp | (wb_resp[k*AXI_RESP_W+:AXI_RESP_W] & {AXI_RESP_W{b_onehot[k]}});
    end
  end

endmodule
