// Assertions for cl2_axi_master.
module cl2_axi_master_chk #(
    parameter int NBANK = 2,
    parameter int IDS   = 64
) (
    input logic                 clk,
    input logic                 rst_n,
    // bank side
    input logic [    NBANK-1:0] bank_ar_valid,
    input logic [ NBANK*38-1:0] bank_ar_line,
    input logic [    NBANK-1:0] bank_ar_half,
    input logic [  NBANK*5-1:0] bank_ar_mshr,
    input logic [    NBANK-1:0] axm_ar_ready,
    input logic [    NBANK-1:0] bank_aw_valid,
    input logic [ NBANK*38-1:0] bank_aw_line,
    input logic [    NBANK-1:0] axm_aw_ready,
    input logic [    NBANK-1:0] bank_w_valid,
    input logic [    NBANK-1:0] bank_w_last,
    input logic [    NBANK-1:0] axm_w_ready,
    input logic [    NBANK-1:0] axm_r_valid,
    input logic [    NBANK-1:0] axm_r_err,
    input logic [    NBANK-1:0] axm_r_dec,
    // memory side
    input logic                 awvalid,
    input logic                 awready,
    input logic [          5:0] awid,
    input logic [         43:0] awaddr,
    input logic [          7:0] awlen,
    input logic [          2:0] awsize,
    input logic [          1:0] awburst,
    input logic                 wvalid,
    input logic                 wready,
    input logic [        255:0] wdata,
    input logic                 wlast,
    input logic                 bvalid,
    input logic                 bready,
    input logic [          5:0] bid,
    input logic                 arvalid,
    input logic                 arready,
    input logic [          5:0] arid,
    input logic [         43:0] araddr,
    input logic [          7:0] arlen,
    input logic [          2:0] arsize,
    input logic [          1:0] arburst,
    input logic                 rvalid,
    input logic                 rready,
    input logic [          5:0] rid,
    input logic                 rlast,
    // write table
    input logic [      IDS-1:0] write_valid,
    input logic [      IDS-1:0] aw_alloc,
    // W ring
    input logic [          1:0] wq_count,
    input logic                 w_take,
    // write fences
    input logic [    NBANK-1:0] fence_open,
    input logic [    NBANK-1:0] fence_close,
    input logic [    NBANK-1:0] fence_done,
    input logic [NBANK*IDS-1:0] fence_pending
);

  // OUTSTANDING IDS
  logic [IDS-1:0] reads_open;
  logic [IDS-1:0] read_second;
  logic [IDS-1:0] writes_open;
  logic           w_second;
  int             aw_ahead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open  <= '0;
      read_second <= '0;
      writes_open <= '0;
      w_second    <= 1'b0;
      aw_ahead    <= 0;
    end else begin
      aw_ahead <= aw_ahead + int'(awvalid && awready) - int'(wvalid && wready && wlast);
      if (arvalid && arready) reads_open[arid] <= 1'b1;
      if (rvalid && rready) begin
        read_second[rid] <= !rlast;
        if (rlast) reads_open[rid] <= 1'b0;
      end
      if (awvalid && awready) writes_open[awid] <= 1'b1;
      if (bvalid && bready) writes_open[bid] <= 1'b0;
      if (wvalid && wready) w_second <= !wlast;
    end
  end

  // KNOWN CONTROLS
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {arvalid, awvalid, wvalid, axm_ar_ready, axm_aw_ready, axm_w_ready, axm_r_valid}
  ))
  else $error("cl2_axi_master: control output unknown");

  // VALID HELD WITH STABLE PAYLOAD
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst}
  ))
  else $error("cl2_axi_master: AR dropped or changed before ARREADY");

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ))
  else $error("cl2_axi_master: AW dropped or changed before AWREADY");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wlast}
  ))
  else $error("cl2_axi_master: W dropped or changed before WREADY");

  // BURST SHAPE
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid |-> arlen == 8'd1 && arsize == 3'd5 && arburst == 2'b10 && araddr[4:0] == 5'd0)
  else $error("cl2_axi_master: AR is not a two-beat WRAP burst at a half");

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    awvalid |-> awlen == 8'd1 && awsize == 3'd5 && awburst == 2'b01 && awaddr[5:0] == 6'd0)
  else $error("cl2_axi_master: AW is not a two-beat INCR line burst");

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> aw_ahead > 0)
  else $error("cl2_axi_master: W beat before the AW of its burst was accepted");

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wlast == w_second)
  else $error("cl2_axi_master: WLAST not on the second beat");

  // IDS
  a_ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> !reads_open[arid])
  else $error("cl2_axi_master: ARID %0d already outstanding", arid);

  a_aw_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> !writes_open[awid])
  else $error("cl2_axi_master: AWID %0d already outstanding", awid);

  a_r_id_open :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> reads_open[rid])
  else $error("cl2_axi_master: R with ID %0d not outstanding", rid);

  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> rlast == read_second[rid])
  else $error("cl2_axi_master: RLAST not on the second beat of ID %0d", rid);

  a_b_id_open :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> writes_open[bid])
  else $error("cl2_axi_master: B with ID %0d not outstanding", bid);

  a_readies_high :
  assert property (@(posedge clk) disable iff (!rst_n) rready && bready)
  else $error("cl2_axi_master: RREADY or BREADY low");

  // WRITE TABLE
  a_table_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) (aw_alloc & write_valid) == '0)
  else $error("cl2_axi_master: write table entry allocated twice");

  // BANK SIDE
  a_r_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(axm_r_valid))
  else $error("cl2_axi_master: R beat sent to two banks");

  a_w_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(axm_w_ready))
  else $error("cl2_axi_master: two banks own the W channel");

  a_aw_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(axm_aw_ready))
  else $error("cl2_axi_master: two AW grants in one cycle");

  a_r_dec_is_error :
  assert property (@(posedge clk) disable iff (!rst_n) (axm_r_valid & axm_r_dec & ~axm_r_err) == '0)
  else $error("cl2_axi_master: DECERR flag on a beat without the error flag");

  a_w_ring_room :
  assert property (@(posedge clk) disable iff (!rst_n) w_take |-> wq_count < 2'd3)
  else $error("cl2_axi_master: W beat taken into a full W ring");

  a_aw_grant_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (axm_aw_ready & ~bank_aw_valid) == '0)
  else $error("cl2_axi_master: AW grant to a bank without a valid AW");

  for (genvar bank = 0; bank < NBANK; bank++) begin : g_bank
    logic bank_w_second;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) bank_w_second <= 1'b0;
      else if (bank_w_valid[bank] && axm_w_ready[bank]) bank_w_second <= !bank_w_last[bank];
    end

    a_bank_w_last :
    assert property (@(posedge clk) disable iff (!rst_n)
      bank_w_valid[bank] && axm_w_ready[bank] |-> bank_w_last[bank] == bank_w_second)
    else $error("cl2_axi_master: bank %0d W last not on the second beat", bank);

    a_bank_ar_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      bank_ar_valid[bank] && !axm_ar_ready[bank] |=> bank_ar_valid[bank] && $stable(
        {bank_ar_line[bank*38+:38], bank_ar_half[bank], bank_ar_mshr[bank*5+:5]}
    ))
    else $error("cl2_axi_master: bank %0d dropped or changed its AR", bank);

    a_bank_aw_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      bank_aw_valid[bank] && !axm_aw_ready[bank] |=> bank_aw_valid[bank] && $stable(
        bank_aw_line[bank*38+:38]
    ))
    else $error("cl2_axi_master: bank %0d dropped or changed its AW", bank);

    // WRITE FENCE
    // A fence is opened, closed once and answered once. What it waits for
    // is always a subset of the outstanding writes, and it answers only
    // when nothing is left.
    logic fence_armed;
    logic fence_asked;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fence_armed <= 1'b0;
        fence_asked <= 1'b0;
      end else begin
        if (fence_open[bank]) fence_armed <= 1'b1;
        else if (fence_done[bank]) fence_armed <= 1'b0;
        if (fence_close[bank]) fence_asked <= 1'b1;
        else if (fence_done[bank]) fence_asked <= 1'b0;
      end
    end

    a_fence_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(fence_done[bank]))
    else $error("cl2_axi_master: bank %0d fence done unknown", bank);

    a_fence_close_armed :
    assert property (@(posedge clk) disable iff (!rst_n)
      fence_close[bank] |-> fence_armed && !fence_asked)
    else $error("cl2_axi_master: bank %0d fence closed without an open fence", bank);

    a_fence_open_idle :
    assert property (@(posedge clk) disable iff (!rst_n) fence_open[bank] |-> !fence_asked)
    else $error("cl2_axi_master: bank %0d fence opened while it is waiting", bank);

    a_fence_done_asked :
    assert property (@(posedge clk) disable iff (!rst_n) fence_done[bank] |-> fence_asked)
    else $error("cl2_axi_master: bank %0d fence done without a close", bank);

    a_fence_done_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) fence_done[bank] |=> !fence_done[bank])
    else $error("cl2_axi_master: bank %0d fence done held", bank);

    a_fence_waits_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n)
      (fence_pending[bank*IDS+:IDS] & ~write_valid) == '0)
    else $error("cl2_axi_master: bank %0d fence waits for a write that had its B", bank);

    a_fence_done_drained :
    assert property (@(posedge clk) disable iff (!rst_n) fence_done[bank] |-> $past(
        fence_pending[bank*IDS+:IDS] == '0
    ))
    else $error("cl2_axi_master: bank %0d fence done with a write awaiting B", bank);
  end

endmodule

bind cl2_axi_master cl2_axi_master_chk #(
    .NBANK(NBANK),
    .IDS  (IDS)
) u_cl2_axi_master_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .bank_ar_valid(bank_ar_valid),
    .bank_ar_line (bank_ar_line),
    .bank_ar_half (bank_ar_half),
    .bank_ar_mshr (bank_ar_mshr),
    .axm_ar_ready (axm_ar_ready),
    .bank_aw_valid(bank_aw_valid),
    .bank_aw_line (bank_aw_line),
    .axm_aw_ready (axm_aw_ready),
    .bank_w_valid (bank_w_valid),
    .bank_w_last  (bank_w_last),
    .axm_w_ready  (axm_w_ready),
    .axm_r_valid  (axm_r_valid),
    .axm_r_err    (axm_r_err),
    .axm_r_dec    (axm_r_dec),
    .awvalid      (m_axi_awvalid),
    .awready      (m_axi_awready),
    .awid         (m_axi_awid),
    .awaddr       (m_axi_awaddr),
    .awlen        (m_axi_awlen),
    .awsize       (m_axi_awsize),
    .awburst      (m_axi_awburst),
    .wvalid       (m_axi_wvalid),
    .wready       (m_axi_wready),
    .wdata        (m_axi_wdata),
    .wlast        (m_axi_wlast),
    .bvalid       (m_axi_bvalid),
    .bready       (m_axi_bready),
    .bid          (m_axi_bid),
    .arvalid      (m_axi_arvalid),
    .arready      (m_axi_arready),
    .arid         (m_axi_arid),
    .araddr       (m_axi_araddr),
    .arlen        (m_axi_arlen),
    .arsize       (m_axi_arsize),
    .arburst      (m_axi_arburst),
    .rvalid       (m_axi_rvalid),
    .rready       (m_axi_rready),
    .rid          (m_axi_rid),
    .rlast        (m_axi_rlast),
    .write_valid  (write_valid_q),
    .aw_alloc     (aw_alloc),
    .wq_count     (wq_count_q),
    .w_take       (w_take),
    .fence_open   (mnt_fence_open),
    .fence_close  (mnt_fence_close),
    .fence_done   (axm_fence_done),
    .fence_pending(fence_pending)
);
