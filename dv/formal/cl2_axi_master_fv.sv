module cl2_axi_master_fv (
    input wire clk,

    // BANK SIDE
    input wire [  1:0] bank_ar_valid,
    input wire [ 75:0] bank_ar_line,
    input wire [  1:0] bank_ar_half,
    input wire [  9:0] bank_ar_mshr,
    input wire [  1:0] bank_aw_valid,
    input wire [ 75:0] bank_aw_line,
    input wire [  1:0] bank_w_valid,
    input wire [511:0] bank_w_data,

    // MAINTENANCE SIDE
    input wire [ 1:0] mnt_fence_open,
    input wire [ 1:0] mnt_fence_close,
    input wire [37:0] mnt_fence_line,
    input wire [37:0] mnt_fence_mask,

    // MEMORY SIDE
    input wire         m_axi_awready,
    input wire         m_axi_wready,
    input wire         m_axi_bvalid,
    input wire [  5:0] m_axi_bid,
    input wire [  1:0] m_axi_bresp,
    input wire         m_axi_arready,
    input wire         m_axi_rvalid,
    input wire [  5:0] m_axi_rid,
    input wire [255:0] m_axi_rdata,
    input wire [  1:0] m_axi_rresp
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IDS = 64;

  // RESET
  reg  started = 1'b0;
  wire rst_n = started;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // MASTER
  wire [  1:0] axm_ar_ready;
  wire [  1:0] axm_r_valid;
  wire [  9:0] axm_r_mshr;
  wire [  1:0] axm_r_half;
  wire [  1:0] axm_r_last;
  wire [  1:0] axm_r_err;
  wire [511:0] axm_r_data;
  wire [  1:0] axm_aw_ready;
  wire [  1:0] axm_w_ready;
  wire         axm_err_valid;
  wire [ 37:0] axm_err_line;
  wire [  1:0] axm_err_bank;
  wire [  1:0] axm_fence_done;
  wire [  1:0] axm_fence_err;
  wire         m_axi_awvalid;
  wire [  5:0] m_axi_awid;
  wire [ 43:0] m_axi_awaddr;
  wire [  7:0] m_axi_awlen;
  wire [  2:0] m_axi_awsize;
  wire [  1:0] m_axi_awburst;
  wire [  3:0] m_axi_awcache;
  wire [  2:0] m_axi_awprot;
  wire         m_axi_wvalid;
  wire [255:0] m_axi_wdata;
  wire [ 31:0] m_axi_wstrb;
  wire         m_axi_wlast;
  wire         m_axi_bready;
  wire         m_axi_arvalid;
  wire [  5:0] m_axi_arid;
  wire [ 43:0] m_axi_araddr;
  wire [  7:0] m_axi_arlen;
  wire [  2:0] m_axi_arsize;
  wire [  1:0] m_axi_arburst;
  wire [  3:0] m_axi_arcache;
  wire [  2:0] m_axi_arprot;
  wire         m_axi_rready;
  reg  [  1:0] bank_w_last;
  reg          m_axi_rlast;

  cl2_axi_master #(
      .NBANK    (2),
      .BANK_BASE(0)
  ) u_master (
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
      .mnt_fence_open (mnt_fence_open),
      .mnt_fence_close(mnt_fence_close),
      .mnt_fence_line (mnt_fence_line),
      .mnt_fence_mask (mnt_fence_mask),
      .axm_fence_done (axm_fence_done),
      .axm_fence_err  (axm_fence_err),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast)
  );

  // BANK BEHAVIOUR
  // A bank holds AR and AW until they are taken, has one read per MSHR
  // outstanding, and sends two W beats per line after its AW.
  reg [1:0] ar_hold_q;
  reg [1:0] aw_hold_q;
  reg [75:0] ar_line_q;
  reg [1:0] ar_half_q;
  reg [9:0] ar_mshr_q;
  reg [75:0] aw_line_q;
  reg [63:0] read_busy_q;  // bank * 32 + MSHR
  reg [1:0] w_beat_q;
  reg [2:0] w_owed_q[0:1];
  integer b;

  always @(*) begin
    for (b = 0; b < 2; b = b + 1) begin
      bank_w_last[b] = w_beat_q[b];
      if (ar_hold_q[b]) begin
        assume (bank_ar_valid[b]);
        assume (bank_ar_line[b*38+:38] == ar_line_q[b*38+:38]);
        assume (bank_ar_half[b] == ar_half_q[b]);
        assume (bank_ar_mshr[b*5+:5] == ar_mshr_q[b*5+:5]);
      end
      if (bank_ar_valid[b]) begin
        assume (!read_busy_q[{b[0], bank_ar_mshr[b*5+:5]}]);
      end
      if (aw_hold_q[b]) begin
        assume (bank_aw_valid[b]);
        assume (bank_aw_line[b*38+:38] == aw_line_q[b*38+:38]);
      end
      if (bank_w_valid[b]) begin
        assume (w_owed_q[b] != 3'd0);
      end
    end
  end

  wire [1:0] ar_take = bank_ar_valid & axm_ar_ready;
  wire [1:0] aw_take = bank_aw_valid & axm_aw_ready;
  wire [1:0] w_take = bank_w_valid & axm_w_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_hold_q   <= 2'd0;
      aw_hold_q   <= 2'd0;
      read_busy_q <= 64'd0;
      w_beat_q    <= 2'd0;
      w_owed_q[0] <= 3'd0;
      w_owed_q[1] <= 3'd0;
    end else begin
      ar_hold_q <= bank_ar_valid & ~axm_ar_ready;
      aw_hold_q <= bank_aw_valid & ~axm_aw_ready;
      for (b = 0; b < 2; b = b + 1) begin
        if (axm_r_valid[b] && axm_r_last[b]) begin
          read_busy_q[{b[0], axm_r_mshr[b*5+:5]}] <= 1'b0;
        end
        if (ar_take[b]) begin
          read_busy_q[{b[0], bank_ar_mshr[b*5+:5]}] <= 1'b1;
        end
        if (w_take[b]) begin
          w_beat_q[b] <= !w_beat_q[b];
        end
        w_owed_q[b] <= w_owed_q[b] + {2'd0, aw_take[b]} - {2'd0, w_take[b] && w_beat_q[b]};
      end
    end
    ar_line_q <= bank_ar_line;
    ar_half_q <= bank_ar_half;
    ar_mshr_q <= bank_ar_mshr;
    aw_line_q <= bank_aw_line;
  end

  // MEMORY BEHAVIOUR
  // R beats come only for outstanding read IDs, two per burst, interleaved
  // freely between IDs. A B comes only for a write whose last W beat has
  // gone out, in the order the AWs went out.
  reg [IDS-1:0] rd_out_q;
  reg [IDS-1:0] rd_beat_q;
  reg [IDS-1:0] wr_out_q;
  reg [IDS-1:0] wr_done_q;
  reg [5:0] aw_fifo_q[0:7];
  reg [2:0] aw_head_q;
  reg [2:0] aw_tail_q;
  wire port_ar = m_axi_arvalid && m_axi_arready;
  wire port_r = m_axi_rvalid && m_axi_rready;
  wire port_aw = m_axi_awvalid && m_axi_awready;
  wire port_w_last = m_axi_wvalid && m_axi_wready && m_axi_wlast;
  wire port_b = m_axi_bvalid && m_axi_bready;

  always @(*) begin
    m_axi_rlast = rd_beat_q[m_axi_rid];
    if (m_axi_rvalid) begin
      assume (rd_out_q[m_axi_rid]);
    end
    if (m_axi_bvalid) begin
      assume (wr_done_q[m_axi_bid]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_out_q  <= {IDS{1'b0}};
      rd_beat_q <= {IDS{1'b0}};
      wr_out_q  <= {IDS{1'b0}};
      wr_done_q <= {IDS{1'b0}};
      aw_head_q <= 3'd0;
      aw_tail_q <= 3'd0;
    end else begin
      if (port_r) begin
        rd_beat_q[m_axi_rid] <= !m_axi_rlast;
        if (m_axi_rlast) begin
          rd_out_q[m_axi_rid] <= 1'b0;
        end
      end
      if (port_ar) begin
        rd_out_q[m_axi_arid] <= 1'b1;
      end
      if (port_b) begin
        wr_out_q[m_axi_bid]  <= 1'b0;
        wr_done_q[m_axi_bid] <= 1'b0;
      end
      if (port_aw) begin
        wr_out_q[m_axi_awid] <= 1'b1;
        aw_fifo_q[aw_tail_q] <= m_axi_awid;
        aw_tail_q <= aw_tail_q + 3'd1;
      end
      if (port_w_last) begin
        wr_done_q[aw_fifo_q[aw_head_q]] <= 1'b1;
        aw_head_q <= aw_head_q + 3'd1;
      end
    end
  end

  // PORT IDS
  // An ID is never reused while its read or write is outstanding, and a W
  // beat never goes out ahead of its AW.
  always @(posedge clk) begin
    if (rst_n) begin
      if (port_ar) begin
        assert (!rd_out_q[m_axi_arid]);
      end
      if (port_aw) begin
        assert (!wr_out_q[m_axi_awid]);
      end
      if (m_axi_wvalid) begin
        assert (aw_head_q != aw_tail_q);
      end
    end
  end

  // TRACKED READ
  // Every read of one bank and MSHR, for one line, is followed from its bank
  // handshake. The three are chosen by the solver and held, and no other
  // MSHR reads that line. The read leaves
  // on the port exactly once with its line and half, after every write to
  // its line taken from the bank no later than the read has its B. Its two
  // R beats reach that bank and MSHR in order, each one cycle after the
  // port beat, and nothing else is delivered to that MSHR.
  reg track_bank;
  reg [4:0] track_mshr;
  reg [37:0] track_line;

  always @(posedge clk) begin
    track_bank <= track_bank;
    track_mshr <= track_mshr;
    track_line <= track_line;
  end

  reg [37:0] wr_line_q[0:IDS-1];
  reg track_v_q;  // accepted from the bank, fill not complete
  reg track_sent_q;  // on the port
  reg track_half_q;
  reg [5:0] track_id_q;
  reg track_beat_q;  // the next delivered beat is the second
  reg expect_q;  // a port beat of the tracked ID arrived in the last cycle
  reg expect_last_q;
  reg expect_second_q;
  reg [3:0] bank_writes_q;  // writes to the line taken from a bank, not yet on the port
  reg [3:0] older_bank_q;  // of those, the ones older than the tracked read
  reg [IDS-1:0] older_ids_q;  // older writes to the line on the port, before their B
  reg [IDS-1:0] line_ids;
  integer i;

  wire [4:0] take_mshr = bank_ar_mshr[track_bank*5+:5];
  wire track_take = ar_take[track_bank] && (take_mshr == track_mshr);
  wire [37:0] port_ar_line = m_axi_araddr[43:6];
  wire [37:0] port_aw_line = m_axi_awaddr[43:6];
  wire port_aw_line_hit = port_aw && (port_aw_line == track_line);
  wire bank_line_write = |(aw_take & {bank_aw_line[75:38] == track_line,
                                      bank_aw_line[37:0] == track_line});
  wire [3:0] bank_writes_next = bank_writes_q + {3'd0, bank_line_write} - {3'd0, port_aw_line_hit};
  wire deliver = axm_r_valid[track_bank] && (axm_r_mshr[track_bank*5+:5] == track_mshr);
  wire track_port_ar = track_v_q && port_ar && (port_ar_line == track_line);

  always @(*) begin
    for (i = 0; i < IDS; i = i + 1) begin
      line_ids[i] = wr_out_q[i] && (wr_line_q[i] == track_line) &&
          !(port_b && (m_axi_bid == i[5:0]));
    end
    if (port_aw_line_hit) begin
      line_ids[m_axi_awid] = 1'b1;
    end
    if (track_take) begin
      assume (bank_ar_line[track_bank*38+:38] == track_line);
    end
    // the tracked line is read only by the tracked MSHR
    for (b = 0; b < 2; b = b + 1) begin
      if (bank_ar_valid[b] && (bank_ar_line[b*38+:38] == track_line)) begin
        assume ((b == track_bank) && (bank_ar_mshr[b*5+:5] == track_mshr));
      end
    end
  end

  always @(posedge clk) begin
    if (port_aw) begin
      wr_line_q[m_axi_awid] <= port_aw_line;
    end
    if (!rst_n) begin
      track_v_q     <= 1'b0;
      track_sent_q  <= 1'b0;
      track_beat_q  <= 1'b0;
      expect_q      <= 1'b0;
      bank_writes_q <= 4'd0;
      older_bank_q  <= 4'd0;
      older_ids_q   <= {IDS{1'b0}};
    end else begin
      expect_q        <= port_r && track_sent_q && (m_axi_rid == track_id_q);
      expect_last_q   <= m_axi_rlast;
      expect_second_q <= rd_beat_q[m_axi_rid];
      bank_writes_q   <= bank_writes_next;
      if (port_aw_line_hit && (older_bank_q != 4'd0)) begin
        older_bank_q <= older_bank_q - 4'd1;
        older_ids_q[m_axi_awid] <= 1'b1;
      end
      if (port_b) begin
        older_ids_q[m_axi_bid] <= 1'b0;
      end
      if (track_port_ar) begin
        track_sent_q <= 1'b1;
        track_id_q   <= m_axi_arid;
      end
      if (deliver) begin
        track_beat_q <= !axm_r_last[track_bank];
        if (axm_r_last[track_bank]) begin
          track_v_q    <= 1'b0;
          track_sent_q <= 1'b0;
        end
      end
      if (track_take) begin
        track_v_q    <= 1'b1;
        track_half_q <= bank_ar_half[track_bank];
        older_bank_q <= bank_writes_next;
        older_ids_q  <= line_ids;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (track_port_ar) begin
        assert (!track_sent_q);
        assert (m_axi_araddr[5] == track_half_q);
        assert (older_bank_q == 4'd0);
        assert ((older_ids_q & wr_out_q) == {IDS{1'b0}});
      end
      assert (deliver == expect_q);
      if (deliver) begin
        assert (track_v_q && track_sent_q);
        assert (axm_r_last[track_bank] == expect_last_q);
        assert (axm_r_half[track_bank] == (track_half_q ^ expect_second_q));
        assert (track_beat_q == expect_second_q);
      end
    end
  end

  // WRITE FENCE
  // The sequencer opens a bank's fence with a scope and closes it once,
  // never in the same cycle, and opens it again only after done. The solver
  // picks a bank and a line that only that bank writes. A close records the
  // writes to the line taken from the bank up to the cycle after it, when
  // the line is in the scope. Done must wait for the B of each of them.
  reg [ 1:0] fence_armed_q;
  reg [ 1:0] fence_asked_q;
  reg [37:0] scope_line_q  [0:1];
  reg [37:0] scope_mask_q  [0:1];

  always @(*) begin
    for (b = 0; b < 2; b = b + 1) begin
      if (mnt_fence_close[b]) begin
        assume (fence_armed_q[b] && !fence_asked_q[b] && !mnt_fence_open[b]);
      end
      if (mnt_fence_open[b]) begin
        assume (!fence_asked_q[b]);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fence_armed_q <= 2'd0;
      fence_asked_q <= 2'd0;
    end else begin
      for (b = 0; b < 2; b = b + 1) begin
        if (mnt_fence_open[b]) begin
          fence_armed_q[b] <= 1'b1;
          scope_line_q[b]  <= mnt_fence_line;
          scope_mask_q[b]  <= mnt_fence_mask;
        end else if (axm_fence_done[b]) begin
          fence_armed_q[b] <= 1'b0;
        end
        if (mnt_fence_close[b]) begin
          fence_asked_q[b] <= 1'b1;
        end else if (axm_fence_done[b]) begin
          fence_asked_q[b] <= 1'b0;
        end
      end
    end
  end

  reg fence_bank;
  reg [37:0] fence_line;

  always @(posedge clk) begin
    fence_bank <= fence_bank;
    fence_line <= fence_line;
  end

  reg fence_close_q;
  reg fence_scoped_q;  // the recorded set below is in force
  reg fence_waited_q;  // the close recorded at least one write
  reg [3:0] fence_bank_writes_q;  // writes to the line taken, not yet on the port
  reg [3:0] fence_older_bank_q;  // of those, the ones the close recorded
  reg [IDS-1:0] fence_older_ids_q;  // recorded writes on the port, before their B
  reg [IDS-1:0] fence_line_ids;

  wire fence_take = aw_take[fence_bank] && (bank_aw_line[fence_bank*38+:38] == fence_line);
  wire fence_port_aw = port_aw && (port_aw_line == fence_line);
  wire [3:0] fence_bank_writes_next = fence_bank_writes_q + {3'd0, fence_take} -
      {3'd0, fence_port_aw};
  wire fence_in_scope = ((fence_line ^ scope_line_q[fence_bank]) & scope_mask_q[fence_bank]) ==
      38'd0;

  always @(*) begin
    for (i = 0; i < IDS; i = i + 1) begin
      fence_line_ids[i] = wr_out_q[i] && (wr_line_q[i] == fence_line) &&
          !(port_b && (m_axi_bid == i[5:0]));
    end
    if (fence_port_aw) begin
      fence_line_ids[m_axi_awid] = 1'b1;
    end
    for (b = 0; b < 2; b = b + 1) begin
      if (bank_aw_valid[b] && (bank_aw_line[b*38+:38] == fence_line)) begin
        assume (b == fence_bank);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fence_close_q       <= 1'b0;
      fence_scoped_q      <= 1'b0;
      fence_waited_q      <= 1'b0;
      fence_bank_writes_q <= 4'd0;
      fence_older_bank_q  <= 4'd0;
      fence_older_ids_q   <= {IDS{1'b0}};
    end else begin
      fence_close_q       <= mnt_fence_close[fence_bank];
      fence_bank_writes_q <= fence_bank_writes_next;
      if (fence_port_aw && (fence_older_bank_q != 4'd0)) begin
        fence_older_bank_q <= fence_older_bank_q - 4'd1;
        fence_older_ids_q[m_axi_awid] <= 1'b1;
      end
      if (port_b) begin
        fence_older_ids_q[m_axi_bid] <= 1'b0;
      end
      if (fence_close_q && fence_in_scope) begin
        fence_scoped_q     <= 1'b1;
        fence_waited_q     <= (fence_bank_writes_next != 4'd0) || (fence_line_ids != {IDS{1'b0}});
        fence_older_bank_q <= fence_bank_writes_next;
        fence_older_ids_q  <= fence_line_ids;
      end else if (axm_fence_done[fence_bank]) begin
        fence_scoped_q <= 1'b0;
        fence_waited_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (b = 0; b < 2; b = b + 1) begin
        if (axm_fence_done[b]) begin
          assert (fence_asked_q[b]);
        end
      end
      if (axm_fence_done[fence_bank] && fence_scoped_q) begin
        assert (fence_older_bank_q == 4'd0);
        assert ((fence_older_ids_q & wr_out_q) == {IDS{1'b0}});
      end
    end
  end

  // REACHABILITY
  always @(posedge clk) begin
    if (rst_n) begin
      cover (axm_fence_done[fence_bank] && fence_waited_q);
    end
  end

endmodule
