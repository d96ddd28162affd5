// Assertions for cl2_io_port and its read and write halves.
module cl2_io_port_chk #(
    parameter int BANKS = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 ctl_init_done,
    input logic                 awready,
    input logic                 wready,
    input logic                 arready,
    input logic                 bvalid,
    input logic                 bready,
    input logic [          5:0] bid,
    input logic [          1:0] bresp,
    input logic                 rvalid,
    input logic                 rready,
    input logic [          5:0] rid,
    input logic [          1:0] rresp,
    input logic                 rlast,
    input logic [        255:0] rdata,
    input logic [    BANKS-1:0] iop_req_valid,
    input logic [  BANKS*3-1:0] iop_req_opcode,
    input logic [ BANKS*44-1:0] iop_req_addr,
    input logic [  BANKS*6-1:0] iop_req_txn,
    input logic [BANKS*512-1:0] iop_req_wdata,
    input logic [ BANKS*64-1:0] iop_req_wstrb,
    input logic [    BANKS-1:0] xbar_req_grant,
    input logic [    BANKS-1:0] xbar_rspd_valid,
    input logic [  BANKS*3-1:0] bank_rspd_opcode,
    input logic [    BANKS-1:0] bank_rspd_last,
    input logic [    BANKS-1:0] xbar_rspc_valid,
    input logic [  BANKS*3-1:0] bank_rspc_opcode,
    input logic [    BANKS-1:0] iop_rsp_free
);

  localparam logic [2:0] BOP_IO_READ = 3'd4;
  localparam logic [2:0] BOP_IO_WRITE = 3'd5;
  localparam logic [2:0] BOP_IO_MERGE = 3'd6;
  localparam logic [2:0] RSP_IO_DATA = 3'd5;
  localparam logic [2:0] RSP_IO_DONE = 3'd6;
  localparam int RSP_SLOTS = 2;

  // CLOSED UNTIL INIT DONE
  a_closed_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      ctl_init_done
  ) |-> !awready && !wready && !arready)
  else $error("cl2_io_port: ready before initialization finished");

  // AXI RESPONSES HELD
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ))
  else $error("cl2_io_port: B dropped or changed before BREADY");

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rresp, rlast, rdata}
  ))
  else $error("cl2_io_port: R dropped or changed before RREADY");

  // PER BANK
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    wire [2:0] opcode = iop_req_opcode[b*3+:3];
    wire [63:0] wstrb = iop_req_wstrb[b*64+:64];
    int messages;  // responses taken and not yet handed back

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) messages <= 0;
      else
        messages <= messages + int'(xbar_rspd_valid[b] && bank_rspd_last[b])
            + int'(xbar_rspc_valid[b]) - int'(iop_rsp_free[b]);
    end

    // Head held until granted. Write data is undefined for a read.
    a_head_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      iop_req_valid[b] && !xbar_req_grant[b] |=> iop_req_valid[b] && $stable(
        {opcode, iop_req_addr[b*44+:44], iop_req_txn[b*6+:6], wstrb}
    ))
    else $error("cl2_io_port: head of bank %0d dropped or changed before its grant", b);

    // Write data comes from the slot arrays one cycle after the head, which
    // is the first cycle a grant can take it.
    a_head_data_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      iop_req_valid[b] && !xbar_req_grant[b] && opcode != BOP_IO_READ
        && $past(iop_req_valid[b] && !xbar_req_grant[b]) |=> $stable(
        iop_req_wdata[b*512+:512]
    ))
    else $error("cl2_io_port: write data of the head of bank %0d changed before its grant", b);

    a_head_opcode :
    assert property (@(posedge clk) disable iff (!rst_n)
      iop_req_valid[b] |-> opcode inside {BOP_IO_READ, BOP_IO_WRITE, BOP_IO_MERGE})
    else $error("cl2_io_port: head of bank %0d with opcode %0d", b, opcode);

    a_head_strobes :
    assert property (@(posedge clk) disable iff (!rst_n) iop_req_valid[b] |->
      (opcode == BOP_IO_READ && wstrb == '0) || (opcode == BOP_IO_WRITE && wstrb == '1)
        || (opcode == BOP_IO_MERGE && wstrb != '0 && wstrb != '1))
    else
      $error("cl2_io_port: head of bank %0d opcode %0d does not fit strobes %h", b, opcode, wstrb);

    a_head_aligned :
    assert property (@(posedge clk) disable iff (!rst_n)
      iop_req_valid[b] |-> iop_req_addr[b*44+:5] == 5'd0)
    else $error("cl2_io_port: head of bank %0d address not aligned to a half line", b);

    // Crossbar rules the port relies on
    a_grant_on_head :
    assert property (@(posedge clk) disable iff (!rst_n) xbar_req_grant[b] |-> iop_req_valid[b])
    else $error("cl2_io_port: bank %0d granted no head", b);

    a_grant_after_head :
    assert property (@(posedge clk) disable iff (!rst_n)
      xbar_req_grant[b] |-> $past(iop_req_valid[b] && !xbar_req_grant[b]))
    else $error("cl2_io_port: bank %0d granted a head in its first cycle", b);

    a_grant_spaced :
    assert property (@(posedge clk) disable iff (!rst_n) xbar_req_grant[b] |=> !xbar_req_grant[b])
    else $error("cl2_io_port: bank %0d granted in two cycles in a row", b);

    // Responses
    a_data_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
      xbar_rspd_valid[b] |-> bank_rspd_opcode[b*3+:3] == RSP_IO_DATA)
    else $error("cl2_io_port: data response of bank %0d is not IO_DATA", b);

    a_control_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
      xbar_rspc_valid[b] |-> bank_rspc_opcode[b*3+:3] == RSP_IO_DONE)
    else $error("cl2_io_port: control response of bank %0d is not IO_DONE", b);

    a_slots_held :
    assert property (@(posedge clk) disable iff (!rst_n) messages >= 0 && messages <= RSP_SLOTS)
    else $error("cl2_io_port: bank %0d holds %0d response slots", b, messages);

    a_free_owed :
    assert property (@(posedge clk) disable iff (!rst_n) iop_rsp_free[b] |-> messages > 0)
    else $error("cl2_io_port: bank %0d slot freed with no response taken", b);
  end

endmodule

// Read half
module cl2_io_rd_chk #(
    parameter int BANKS    = 4,
    parameter int SLOTS    = 64,
    parameter int SLOT_W   = 4,
    parameter int GID_W    = 6,
    parameter int BURSTS   = 64,
    parameter int BURST_W  = 6,
    parameter int WAIT_W   = 7,
    parameter int WAIT_CAP = 2
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      ar_in_take,
    input logic                      ar_hold,
    input logic [  BANKS*WAIT_W-1:0] wait_count,
    input logic [  BANKS*WAIT_W-1:0] wait_kept,
    input logic                      beat_valid_s2,
    input logic                      r_fifo_ready,
    input logic [         SLOTS-1:0] rs_busy,
    input logic [         SLOTS-1:0] rs_issued,
    input logic [       2*SLOTS-1:0] rs_arrived,
    input logic [         BANKS-1:0] rd_issue,
    input logic [   BANKS*GID_W-1:0] head_gid,
    input logic [         BANKS-1:0] xbar_rspd_valid,
    input logic [   BANKS*GID_W-1:0] rsp_gid,
    input logic [         BANKS-1:0] bank_rspd_half,
    input logic [        BURSTS-1:0] rb_valid,
    input logic [        BURSTS-1:0] rb_tail,
    input logic [        BURSTS-1:0] rb_pred_valid,
    input logic [BURSTS*BURST_W-1:0] rb_pred,
    input logic [      BURSTS*6-1:0] rb_id,
    input logic                      sp_active,
    input logic [       BURST_W-1:0] sp_burst
);

  localparam int SLOTS_PER_BANK = SLOTS / BANKS;

  function automatic bit two_tails(logic [BURSTS-1:0] live, logic [BURSTS-1:0] tail,
                                   logic [BURSTS*6-1:0] ids);
    for (int i = 0; i < BURSTS; i++)
    for (int j = i + 1; j < BURSTS; j++)
    if (live[i] && live[j] && tail[i] && tail[j] && ids[i*6+:6] == ids[j*6+:6]) return 1;
    return 0;
  endfunction

  a_r_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid_s2 |-> r_fifo_ready)
  else $error("cl2_io_rd: beat pushed into a full R queue");

  a_one_tail :
  assert property (@(posedge clk) disable iff (!rst_n) !two_tails(rb_valid, rb_tail, rb_id))
  else $error("cl2_io_rd: two youngest bursts for one ID");

  a_split_burst_live :
  assert property (@(posedge clk) disable iff (!rst_n) sp_active |-> rb_valid[sp_burst])
  else $error("cl2_io_rd: splitter works for a burst that is not open");

  for (genvar k = 0; k < BURSTS; k++) begin : g_burst
    a_pred_live :
    assert property (@(posedge clk) disable iff (!rst_n)
      rb_valid[k] && rb_pred_valid[k] |-> rb_valid[rb_pred[k*BURST_W+:BURST_W]])
    else $error("cl2_io_rd: burst %0d waits for a burst that is not open", k);
  end

  // Lines waiting for a grant: a handshake only while every bank stays
  // below the cap after this cycle's grants, and the count covers the
  // bank's waiting slots plus at most the two AR queue entries and the
  // splitter's line.
  function automatic int most_kept();
    int most = 0;
    for (int b = 0; b < BANKS; b++)
    if (int'(wait_kept[b*WAIT_W+:WAIT_W]) > most) most = int'(wait_kept[b*WAIT_W+:WAIT_W]);
    return most;
  endfunction

  a_take_below_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_in_take |-> !ar_hold && most_kept() < WAIT_CAP)
  else $error("cl2_io_rd: AR taken with %0d lines waiting for one bank", most_kept());

  a_hold_at_cap :
  assert property (@(posedge clk) disable iff (!rst_n) most_kept() >= WAIT_CAP |-> ar_hold)
  else $error("cl2_io_rd: ARREADY open with %0d lines waiting for one bank", most_kept());

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    wire [GID_W-1:0] issue_slot = head_gid[b*GID_W+:GID_W];
    wire [GID_W-1:0] data_slot = rsp_gid[b*GID_W+:GID_W];
    wire [SLOTS_PER_BANK-1:0] slot_waits = rs_busy[b*SLOTS_PER_BANK+:SLOTS_PER_BANK]
        & ~rs_issued[b*SLOTS_PER_BANK+:SLOTS_PER_BANK];
    int waits;
    int slots_waiting;

    assign waits = int'(wait_count[b*WAIT_W+:WAIT_W]);
    assign slots_waiting = $countones(slot_waits);

    a_wait_covers_slots :
    assert property (@(posedge clk) disable iff (!rst_n)
      waits >= slots_waiting && waits <= slots_waiting + 3)
    else
      $error(
          "cl2_io_rd: bank %0d counts %0d lines waiting with %0d slots waiting",
          b,
          waits,
          slots_waiting
      );

    a_issue_waiting :
    assert property (@(posedge clk) disable iff (!rst_n)
      rd_issue[b] |-> rs_busy[issue_slot] && !rs_issued[issue_slot])
    else $error("cl2_io_rd: bank %0d granted a read slot that is not waiting", b);

    a_data_expected :
    assert property (@(posedge clk) disable iff (!rst_n) xbar_rspd_valid[b] |->
      rs_busy[data_slot] && rs_issued[data_slot] && !rs_arrived[{data_slot, bank_rspd_half[b]}])
    else
      $error(
          "cl2_io_rd: bank %0d sent data for slot %0d half %0d that does not wait for it",
          b,
          data_slot,
          bank_rspd_half[b]
      );
  end

endmodule

// Write half
module cl2_io_wr_chk #(
    parameter int BANKS   = 4,
    parameter int SLOTS   = 16,
    parameter int GID_W   = 4,
    parameter int BURSTS  = 8,
    parameter int COUNT_W = 7
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [         SLOTS-1:0] ws_busy,
    input logic [         SLOTS-1:0] ws_ready,
    input logic [       SLOTS*3-1:0] ws_burst,
    input logic [         BANKS-1:0] wr_issue,
    input logic [   BANKS*GID_W-1:0] head_gid,
    input logic [         BANKS-1:0] xbar_rspc_valid,
    input logic [       BANKS*6-1:0] bank_rspc_txn,
    input logic [        BURSTS-1:0] wb_valid,
    input logic [        BURSTS-1:0] wb_done,
    input logic [        BURSTS-1:0] wb_tail,
    input logic [        BURSTS-1:0] wb_pred_valid,
    input logic [      BURSTS*6-1:0] wb_id,
    input logic [BURSTS*COUNT_W-1:0] wb_count,
    input logic [BURSTS*COUNT_W-1:0] count_down,
    input logic [        BURSTS-1:0] complete_ready,
    input logic                      b_fifo_ready
);

  function automatic bit two_tails(logic [BURSTS-1:0] live, logic [BURSTS-1:0] tail,
                                   logic [BURSTS*6-1:0] ids);
    for (int i = 0; i < BURSTS; i++)
    for (int j = i + 1; j < BURSTS; j++)
    if (live[i] && live[j] && tail[i] && tail[j] && ids[i*6+:6] == ids[j*6+:6]) return 1;
    return 0;
  endfunction

  a_b_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) complete_ready != '0 |-> b_fifo_ready)
  else $error("cl2_io_wr: B pushed into a full B queue");

  a_ready_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (ws_ready & ~ws_busy) == '0)
  else $error("cl2_io_wr: a closed line holds no slot");

  a_one_tail :
  assert property (@(posedge clk) disable iff (!rst_n) !two_tails(
      wb_valid & ~wb_done, wb_tail, wb_id
  ))
  else $error("cl2_io_wr: two youngest incomplete bursts for one ID");

  for (genvar k = 0; k < BURSTS; k++) begin : g_burst
    a_done_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
      count_down[k*COUNT_W+:COUNT_W] != '0 |-> wb_valid[k] && !wb_done[k]
        && count_down[k*COUNT_W+:COUNT_W] <= wb_count[k*COUNT_W+:COUNT_W])
    else $error("cl2_io_wr: IO_DONE for burst %0d with no operation in flight", k);
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    wire [GID_W-1:0] issue_slot = head_gid[b*GID_W+:GID_W];

    a_issue_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
      wr_issue[b] |-> ws_ready[issue_slot] && !wb_pred_valid[ws_burst[issue_slot*3+:3]])
    else $error("cl2_io_wr: bank %0d granted a write that is not ready or waits for its ID", b);

    a_done_txn :
    assert property (@(posedge clk) disable iff (!rst_n)
      xbar_rspc_valid[b] |-> bank_rspc_txn[b*6+3+:3] == 3'd0)
    else $error("cl2_io_wr: IO_DONE of bank %0d with a transaction ID the port never sends", b);
  end

endmodule

bind cl2_io_port cl2_io_port_chk #(
    .BANKS(BANKS)
) u_cl2_io_port_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctl_init_done   (ctl_init_done),
    .awready         (io_axi_awready),
    .wready          (io_axi_wready),
    .arready         (io_axi_arready),
    .bvalid          (io_axi_bvalid),
    .bready          (io_axi_bready),
    .bid             (io_axi_bid),
    .bresp           (io_axi_bresp),
    .rvalid          (io_axi_rvalid),
    .rready          (io_axi_rready),
    .rid             (io_axi_rid),
    .rresp           (io_axi_rresp),
    .rlast           (io_axi_rlast),
    .rdata           (io_axi_rdata),
    .iop_req_valid   (iop_req_valid),
    .iop_req_opcode  (iop_req_opcode),
    .iop_req_addr    (iop_req_addr),
    .iop_req_txn     (iop_req_txn),
    .iop_req_wdata   (iop_req_wdata),
    .iop_req_wstrb   (iop_req_wstrb),
    .xbar_req_grant  (xbar_req_grant),
    .xbar_rspd_valid (xbar_rspd_valid),
    .bank_rspd_opcode(bank_rspd_opcode),
    .bank_rspd_last  (bank_rspd_last),
    .xbar_rspc_valid (xbar_rspc_valid),
    .bank_rspc_opcode(bank_rspc_opcode),
    .iop_rsp_free    (iop_rsp_free)
);

bind cl2_io_rd cl2_io_rd_chk #(
    .BANKS   (BANKS),
    .SLOTS   (SLOTS),
    .SLOT_W  (SLOT_W),
    .GID_W   (GID_W),
    .BURSTS  (BURSTS),
    .BURST_W (BURST_W),
    .WAIT_W  (WAIT_W),
    .WAIT_CAP(WAIT_CAP)
) u_cl2_io_rd_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ar_in_take     (ar_in_take),
    .ar_hold        (ar_hold),
    .wait_count     (u_slot.wait_count),
    .wait_kept      (u_slot.wait_kept),
    .beat_valid_s2  (beat_valid_s2),
    .r_fifo_ready   (u_data.r_fifo_ready),
    .rs_busy        (u_slot.rs_busy),
    .rs_issued      (u_slot.rs_issued),
    .rs_arrived     (rs_arrived),
    .rd_issue       (rd_issue),
    .head_gid       (u_slot.head_gid),
    .xbar_rspd_valid(xbar_rspd_valid),
    .rsp_gid        (rsp_gid),
    .bank_rspd_half (bank_rspd_half),
    .rb_valid       (u_seq.rb_valid),
    .rb_tail        (u_seq.rb_tail),
    .rb_pred_valid  (u_seq.rb_pred_valid),
    .rb_pred        (u_seq.rb_pred),
    .rb_id          (u_seq.rb_id),
    .sp_active      (sp_active),
    .sp_burst       (sp_burst)
);

bind cl2_io_wctl cl2_io_wr_chk #(
    .BANKS  (BANKS),
    .SLOTS  (SLOTS),
    .GID_W  (GID_W),
    .BURSTS (BURSTS),
    .COUNT_W(COUNT_W)
) u_cl2_io_wr_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ws_busy        (ws_busy),
    .ws_ready       (ws_ready),
    .ws_burst       (ws_burst),
    .wr_issue       (wr_issue),
    .head_gid       (head_gid),
    .xbar_rspc_valid(xbar_rspc_valid),
    .bank_rspc_txn  (bank_rspc_txn),
    .wb_valid       (wb_valid),
    .wb_done        (wb_done),
    .wb_tail        (wb_tail),
    .wb_pred_valid  (wb_pred_valid),
    .wb_id          (wb_id),
    .wb_count       (wb_count),
    .count_down     (count_down),
    .complete_ready (complete_ready),
    .b_fifo_ready   (b_fifo_ready)
);
