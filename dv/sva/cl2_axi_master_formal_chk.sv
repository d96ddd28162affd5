// Simulation twins of the AXI master properties proved formally.
module cl2_axi_master_formal_chk #(
    parameter int NBANK = 2,
    parameter int IDS   = 64
) (
    input logic                clk,
    input logic                rst_n,
    input logic [   NBANK-1:0] bank_ar_valid,
    input logic [NBANK*38-1:0] bank_ar_line,
    input logic [   NBANK-1:0] bank_ar_half,
    input logic [ NBANK*5-1:0] bank_ar_mshr,
    input logic [   NBANK-1:0] axm_ar_ready,
    input logic [   NBANK-1:0] axm_r_valid,
    input logic [ NBANK*5-1:0] axm_r_mshr,
    input logic [   NBANK-1:0] axm_r_half,
    input logic [   NBANK-1:0] axm_r_last,
    input logic [   NBANK-1:0] bank_aw_valid,
    input logic [NBANK*38-1:0] bank_aw_line,
    input logic [   NBANK-1:0] axm_aw_ready,
    input logic                awvalid,
    input logic                awready,
    input logic [         5:0] awid,
    input logic [        43:0] awaddr,
    input logic                bvalid,
    input logic                bready,
    input logic [         5:0] bid,
    input logic                arvalid,
    input logic                arready,
    input logic [         5:0] arid,
    input logic [        43:0] araddr,
    input logic                rvalid,
    input logic                rready,
    input logic [         5:0] rid,
    input logic                rlast,
    input logic [   NBANK-1:0] fence_open,
    input logic [   NBANK-1:0] fence_close,
    input logic [        37:0] fence_line,
    input logic [        37:0] fence_mask,
    input logic [   NBANK-1:0] fence_done
);

  localparam int READS = NBANK * 32;

  // MODEL
  // Reads are kept per bank and MSHR from their bank handshake, with the
  // writes to their line that were outstanding then. Port IDs map back to
  // the read that took them.
  logic [37:0] read_line[READS];
  logic read_half[READS];
  logic read_open[READS];
  logic read_sent[READS];
  logic [IDS-1:0] read_older[READS];
  int read_waiting[READS];  // older writes still between the bank and the port
  int id_read[IDS];
  logic id_second[IDS];
  logic [37:0] write_line[IDS];
  logic write_open[IDS];
  int bank_writes[logic [37:0]];  // writes taken from a bank, not yet on the port
  logic expect_v;
  int expect_read;
  logic expect_last;
  logic expect_second;
  bit sent_ok;
  bit sent_unique;
  bit sent_after_writes;
  bit half_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (read_open[r]) begin
        read_open[r] <= 1'b0;
        read_sent[r] <= 1'b0;
      end
      foreach (write_open[i]) write_open[i] <= 1'b0;
      foreach (id_second[i]) id_second[i] <= 1'b0;
      bank_writes.delete();
      expect_v <= 1'b0;
    end else begin
      // port beat expected at the bank in the next cycle
      expect_v <= rvalid && rready;
      expect_read <= id_read[rid];
      expect_last <= rlast;
      expect_second <= id_second[rid];
      if (rvalid && rready) begin
        id_second[rid] <= !rlast;
      end
      if (axm_r_valid != '0) begin
        for (int b = 0; b < NBANK; b++) begin
          if (axm_r_valid[b] && axm_r_last[b]) begin
            read_open[b*32+axm_r_mshr[b*5+:5]] <= 1'b0;
            read_sent[b*32+axm_r_mshr[b*5+:5]] <= 1'b0;
          end
        end
      end

      // writes
      for (int b = 0; b < NBANK; b++) begin
        if (bank_aw_valid[b] && axm_aw_ready[b]) begin
          bank_writes[bank_aw_line[b*38+:38]]++;
        end
      end
      if (awvalid && awready) begin
        write_open[awid] <= 1'b1;
        write_line[awid] <= awaddr[43:6];
        bank_writes[awaddr[43:6]]--;
        foreach (read_open[r]) begin
          if (read_open[r] && (read_line[r] == awaddr[43:6]) && (read_waiting[r] > 0)) begin
            read_waiting[r]--;
            read_older[r][awid] <= 1'b1;
          end
        end
      end
      if (bvalid && bready) begin
        write_open[bid] <= 1'b0;
        foreach (read_older[r]) read_older[r][bid] <= 1'b0;
      end

      // reads
      for (int b = 0; b < NBANK; b++) begin
        if (bank_ar_valid[b] && axm_ar_ready[b]) begin
          automatic int r = b * 32 + bank_ar_mshr[b*5+:5];
          automatic logic [37:0] line = bank_ar_line[b*38+:38];
          read_open[r] <= 1'b1;
          read_sent[r] <= 1'b0;
          read_line[r] <= line;
          read_half[r] <= bank_ar_half[b];
          read_waiting[r] <= bank_writes.exists(line) ? bank_writes[line] : 0;
          for (int i = 0; i < IDS; i++) begin
            read_older[r][i] <= write_open[i] && (write_line[i] == line) &&
                !(bvalid && bready && (bid == i[5:0]));
          end
        end
      end
      if (arvalid && arready) begin
        foreach (read_open[r]) begin
          if (read_open[r] && !read_sent[r] && (read_line[r] == araddr[43:6])) begin
            read_sent[r]  <= 1'b1;
            id_read[arid] <= r;
          end
        end
      end
    end
  end

  // Checks made at the port AR handshake on the model state before it.
  always_comb begin
    sent_ok = 1'b0;
    sent_unique = 1'b1;
    sent_after_writes = 1'b1;
    half_ok = 1'b1;
    foreach (read_open[r]) begin
      if (read_open[r] && (read_line[r] == araddr[43:6])) begin
        if (read_sent[r]) sent_unique = 1'b0;
        else begin
          sent_ok = 1'b1;
          if (read_half[r] != araddr[5]) half_ok = 1'b0;
          if ((read_waiting[r] != 0) || (read_older[r] != '0)) sent_after_writes = 1'b0;
        end
      end
    end
  end

  // READS ON THE PORT
  // Each AR belongs to one open read, goes out once, carries its critical
  // half and waits for every older write to its line.
  a_ar_belongs :
  assert property (@(posedge clk) disable iff (!rst_n) (arvalid && arready) |-> sent_ok);
  a_ar_once :
  assert property (@(posedge clk) disable iff (!rst_n) (arvalid && arready) |-> sent_unique);
  a_ar_half :
  assert property (@(posedge clk) disable iff (!rst_n) (arvalid && arready) |-> half_ok);
  a_ar_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) (arvalid && arready) |-> sent_after_writes);

  // R ROUTING
  // Every port beat reaches the bank and MSHR of its read in the next cycle
  // with its half and last flag, and nothing else reaches a bank.
  a_r_delivered :
  assert property (@(posedge clk) disable iff (!rst_n) (axm_r_valid != '0) == expect_v);

  generate
    for (genvar b = 0; b < NBANK; b++) begin : g_bank
      a_r_route :
      assert property (@(posedge clk) disable iff (!rst_n)
          axm_r_valid[b] |-> (expect_read == b * 32 + axm_r_mshr[b*5+:5]) &&
          read_open[expect_read] && read_sent[expect_read] &&
          (axm_r_last[b] == expect_last) &&
          (axm_r_half[b] == (read_half[expect_read] ^ expect_second)));
    end
  endgenerate

  // WRITE FENCES
  // Writes are kept in take order from the bank handshake to the port AW.
  // The cycle after a close marks every write of its bank in the scope,
  // taken up to that cycle and still without a B. Done must find none
  // left.
  localparam int BANK_W = $clog2(NBANK + 1);

  typedef struct packed {
    logic [BANK_W-1:0] bank;
    logic [37:0] line;
    logic marked;
  } taken_t;

  taken_t taken[$];
  logic [BANK_W-1:0] id_bank[IDS];
  logic [IDS-1:0] id_marked;
  logic [37:0] scope_line[NBANK];
  logic [37:0] scope_mask[NBANK];
  logic [NBANK-1:0] close_q;
  logic [NBANK-1:0] fence_left;
  bit aw_in_order;

  function automatic logic in_scope(input int bank, input logic [37:0] line);
    in_scope = ((line ^ scope_line[bank]) & scope_mask[bank]) == '0;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken.delete();
      id_marked <= '0;
      close_q   <= '0;
    end else begin
      automatic taken_t head;
      close_q <= fence_close;
      for (int b = 0; b < NBANK; b++) begin
        if (fence_open[b]) begin
          scope_line[b] <= fence_line;
          scope_mask[b] <= fence_mask;
        end
      end

      // marks on the state before this cycle's handshakes
      foreach (taken[t]) begin
        if (close_q[taken[t].bank] && in_scope(int'(taken[t].bank), taken[t].line)) begin
          taken[t].marked = 1'b1;
        end
      end
      for (int i = 0; i < IDS; i++) begin
        if (write_open[i] && close_q[id_bank[i]] && in_scope(
                int'(id_bank[i]), write_line[i]
            ) && !(bvalid && bready && (bid == i[5:0]))) begin
          id_marked[i] <= 1'b1;
        end
      end

      if (awvalid && awready && (taken.size() != 0)) begin
        head = taken.pop_front();
        id_bank[awid]   <= head.bank;
        id_marked[awid] <= head.marked;
      end
      if (bvalid && bready) begin
        id_marked[bid] <= 1'b0;
      end
      for (int b = 0; b < NBANK; b++) begin
        if (bank_aw_valid[b] && axm_aw_ready[b]) begin
          taken.push_back('{bank: BANK_W'(b), line: bank_aw_line[b*38+:38],
                          marked: close_q[b] && in_scope(b, bank_aw_line[b*38+:38])});
        end
      end
    end
  end

  always_comb begin
    fence_left  = '0;
    aw_in_order = (taken.size() != 0) && (taken[0].line == awaddr[43:6]);
    foreach (taken[t]) begin
      if (taken[t].marked) fence_left[taken[t].bank] = 1'b1;
    end
    for (int i = 0; i < IDS; i++) begin
      if (id_marked[i] && write_open[i]) fence_left[id_bank[i]] = 1'b1;
    end
  end

  // Each port AW carries the line of the oldest write taken from a bank.
  a_aw_take_order :
  assert property (@(posedge clk) disable iff (!rst_n) (awvalid && awready) |-> aw_in_order);

  generate
    for (genvar b = 0; b < NBANK; b++) begin : g_fence
      a_fence_after_b :
      assert property (@(posedge clk) disable iff (!rst_n) fence_done[b] |-> !fence_left[b]);
    end
  endgenerate

endmodule

bind cl2_axi_master cl2_axi_master_formal_chk #(
    .NBANK(NBANK)
) u_cl2_axi_master_formal_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .bank_ar_valid(bank_ar_valid),
    .bank_ar_line (bank_ar_line),
    .bank_ar_half (bank_ar_half),
    .bank_ar_mshr (bank_ar_mshr),
    .axm_ar_ready (axm_ar_ready),
    .axm_r_valid  (axm_r_valid),
    .axm_r_mshr   (axm_r_mshr),
    .axm_r_half   (axm_r_half),
    .axm_r_last   (axm_r_last),
    .bank_aw_valid(bank_aw_valid),
    .bank_aw_line (bank_aw_line),
    .axm_aw_ready (axm_aw_ready),
    .awvalid      (m_axi_awvalid),
    .awready      (m_axi_awready),
    .awid         (m_axi_awid),
    .awaddr       (m_axi_awaddr),
    .bvalid       (m_axi_bvalid),
    .bready       (m_axi_bready),
    .bid          (m_axi_bid),
    .arvalid      (m_axi_arvalid),
    .arready      (m_axi_arready),
    .arid         (m_axi_arid),
    .araddr       (m_axi_araddr),
    .rvalid       (m_axi_rvalid),
    .rready       (m_axi_rready),
    .rid          (m_axi_rid),
    .rlast        (m_axi_rlast),
    .fence_open   (mnt_fence_open),
    .fence_close  (mnt_fence_close),
    .fence_line   (mnt_fence_line),
    .fence_mask   (mnt_fence_mask),
    .fence_done   (axm_fence_done)
);
