// AXI4 memory master shared by the banks of one port.
module cl2_axi_master #(
    parameter integer NBANK     = 2,
    parameter integer BANK_BASE = 0
) (
    clk,
    rst_n,
    bank_ar_valid,
    bank_ar_line,
    bank_ar_half,
    bank_ar_mshr,
    axm_ar_ready,
    axm_r_valid,
    axm_r_mshr,
    axm_r_half,
    axm_r_last,
    axm_r_err,
    axm_r_dec,
    axm_r_data,
    bank_aw_valid,
    bank_aw_line,
    axm_aw_ready,
    bank_w_valid,
    bank_w_data,
    bank_w_last,
    axm_w_ready,
    axm_err_valid,
    axm_err_line,
    axm_err_bank,
    mnt_fence_open,
    mnt_fence_close,
    mnt_fence_line,
    mnt_fence_mask,
    axm_fence_done,
    axm_fence_err,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are unused here
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // CONSTANTS
  localparam integer IDS = 1 << CL2_AXI_ID_W;  // read IDs, also write table entries
  localparam integer ORDER_DEPTH = 4;  // bursts accepted ahead of their W beats
  localparam integer ORDER_PTR_W = 2;
  localparam integer ORDER_COUNT_W = 3;
  localparam integer AW_AHEAD_W = 3;  // at most two queued AWs and ORDER_DEPTH bursts
  localparam [ORDER_COUNT_W-1:0] ORDER_FULL = ORDER_DEPTH[ORDER_COUNT_W-1:0];
  localparam integer AXI_LEN_W = 8;
  localparam integer AXI_SIZE_W = 3;
  localparam integer AXI_BURST_W = 2;
  localparam integer AXI_CACHE_W = 4;
  localparam integer AXI_PROT_W = 3;
  localparam integer AXI_RESP_W = 2;
  localparam [AXI_LEN_W-1:0] AXI_LEN_LINE = 8'd1;  // two beats
  localparam [AXI_SIZE_W-1:0] AXI_SIZE_BEAT = 3'd5;  // 32 bytes
  localparam [AXI_CACHE_W-1:0] AXI_CACHE_MEM = 4'b0011;
  localparam [AXI_PROT_W-1:0] AXI_PROT_MEM = 3'b000;
  localparam [CL2_BEAT_W/8-1:0] AXI_STRB_ALL = {(CL2_BEAT_W / 8) {1'b1}};
  localparam [CL2_BANK_ID_W-1:0] BASE_BANK = BANK_BASE[CL2_BANK_ID_W-1:0];

  // PORTS
  input wire clk;
  input wire rst_n;

  input wire [NBANK-1:0] bank_ar_valid;
  input wire [NBANK*CL2_LA_W-1:0] bank_ar_line;
  input wire [NBANK-1:0] bank_ar_half;
  input wire [NBANK*CL2_MSHR_W-1:0] bank_ar_mshr;
  output wire [NBANK-1:0] axm_ar_ready;

  output wire [NBANK-1:0] axm_r_valid;
  output wire [NBANK*CL2_MSHR_W-1:0] axm_r_mshr;
  output wire [NBANK-1:0] axm_r_half;
  output wire [NBANK-1:0] axm_r_last;
  output wire [NBANK-1:0] axm_r_err;
  output wire [NBANK-1:0] axm_r_dec;
  output wire [NBANK*CL2_BEAT_W-1:0] axm_r_data;

  input wire [NBANK-1:0] bank_aw_valid;
  input wire [NBANK*CL2_LA_W-1:0] bank_aw_line;
  output wire [NBANK-1:0] axm_aw_ready;
  input wire [NBANK-1:0] bank_w_valid;
  input wire [NBANK*CL2_BEAT_W-1:0] bank_w_data;
  input wire [NBANK-1:0] bank_w_last;
  output wire [NBANK-1:0] axm_w_ready;

  output wire axm_err_valid;
  output wire [CL2_LA_W-1:0] axm_err_line;
  output wire [CL2_BANK_ID_W-1:0] axm_err_bank;

  input wire [NBANK-1:0] mnt_fence_open;
  input wire [NBANK-1:0] mnt_fence_close;
  input wire [CL2_LA_W-1:0] mnt_fence_line;
  input wire [CL2_LA_W-1:0] mnt_fence_mask;  // line bits that must match, zero for every write
  output wire [NBANK-1:0] axm_fence_done;
  output wire [NBANK-1:0] axm_fence_err;

  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [CL2_AXI_ID_W-1:0] m_axi_awid;
  output wire [CL2_PA_W-1:0] m_axi_awaddr;
  output wire [AXI_LEN_W-1:0] m_axi_awlen;
  output wire [AXI_SIZE_W-1:0] m_axi_awsize;
  output wire [AXI_BURST_W-1:0] m_axi_awburst;
  output wire [AXI_CACHE_W-1:0] m_axi_awcache;
  output wire [AXI_PROT_W-1:0] m_axi_awprot;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  output wire [CL2_BEAT_W-1:0] m_axi_wdata;
  output wire [CL2_BEAT_W/8-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  input wire [CL2_AXI_ID_W-1:0] m_axi_bid;
  input wire [AXI_RESP_W-1:0] m_axi_bresp;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  output wire [CL2_AXI_ID_W-1:0] m_axi_arid;
  output wire [CL2_PA_W-1:0] m_axi_araddr;
  output wire [AXI_LEN_W-1:0] m_axi_arlen;
  output wire [AXI_SIZE_W-1:0] m_axi_arsize;
  output wire [AXI_BURST_W-1:0] m_axi_arburst;
  output wire [AXI_CACHE_W-1:0] m_axi_arcache;
  output wire [AXI_PROT_W-1:0] m_axi_arprot;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  input wire [CL2_AXI_ID_W-1:0] m_axi_rid;
  input wire [CL2_BEAT_W-1:0] m_axi_rdata;
  input wire [AXI_RESP_W-1:0] m_axi_rresp;
  input wire m_axi_rlast;

  // WRITE TABLE
  // Entry i holds the line of the outstanding write with AWID i, from the
  // bank handshake until its B.
  reg [IDS-1:0] write_valid_q;
  reg [CL2_LA_W-1:0] write_line_q[0:IDS-1];
  reg write_bank_q[0:IDS-1];

  function automatic [IDS-1:0] write_match;
    input [CL2_LA_W-1:0] line;
    integer i;
    begin
      for (i = 0; i < IDS; i = i + 1) begin
        write_match[i] = write_valid_q[i] && (write_line_q[i] == line);
      end
    end
  endfunction

  function automatic [IDS-1:0] id_bit;
    input [CL2_AXI_ID_W-1:0] id;
    begin
      id_bit = {{(IDS - 1) {1'b0}}, 1'b1} << id;
    end
  endfunction

  function automatic [CL2_AXI_ID_W-1:0] first_set;
    input [IDS-1:0] vector;
    integer i;
    begin
      first_set = {CL2_AXI_ID_W{1'b0}};
      for (i = IDS - 1; i >= 0; i = i - 1) begin
        if (vector[i]) begin
          first_set = i[CL2_AXI_ID_W-1:0];
        end
      end
    end
  endfunction

  // AXI INPUT REGISTERS
  // R and B are registered at the port and used only from the registers.
  // The readies reach only the output stage of their own channel.
  reg r_valid_q;
  reg [CL2_AXI_ID_W-1:0] r_id_q;
  reg [AXI_RESP_W-1:0] r_resp_q;
  reg r_last_q;
  reg [CL2_BEAT_W-1:0] r_data_q;
  reg b_valid_q;
  reg [CL2_AXI_ID_W-1:0] b_id_q;
  reg [AXI_RESP_W-1:0] b_resp_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      r_valid_q <= m_axi_rvalid && m_axi_rready;
      b_valid_q <= m_axi_bvalid && m_axi_bready;
    end
  end

  always @(posedge clk) begin
    if (m_axi_rvalid) begin
      r_id_q   <= m_axi_rid;
      r_resp_q <= m_axi_rresp;
      r_last_q <= m_axi_rlast;
      r_data_q <= m_axi_rdata;
    end
    if (m_axi_bvalid) begin
      b_id_q   <= m_axi_bid;
      b_resp_q <= m_axi_bresp;
    end
  end

  // The readies follow the synchronized reset, so they are low in reset and
  // high from the first cycle out of it.
  assign m_axi_rready = rst_n;
  assign m_axi_bready = rst_n;

  // B RESPONSES
  wire [IDS-1:0] b_free = b_valid_q ? id_bit(b_id_q) : {IDS{1'b0}};
  wire b_error = (b_resp_q == CL2_AXI_SLVERR) || (b_resp_q == CL2_AXI_DECERR);
  reg err_valid_q;
  reg [CL2_LA_W-1:0] err_line_q;
  reg [CL2_BANK_ID_W-1:0] err_bank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= b_valid_q && b_error;
    end
  end

  always @(posedge clk) begin
    if (b_valid_q) begin
      err_line_q <= write_line_q[b_id_q];
      err_bank_q <= BASE_BANK + {{(CL2_BANK_ID_W - 1) {1'b0}}, write_bank_q[b_id_q]};
    end
  end

  assign axm_err_valid = err_valid_q;
  assign axm_err_line  = err_line_q;
  assign axm_err_bank  = err_bank_q;

  // AW GRANT
  // axm_aw_ready is a one-cycle grant given only to a bank whose AW was
  // valid and hazard-free in the cycle before, so the handshake is certain
  // and the granted write ID is committed without a second check.
  reg [NBANK-1:0] aw_grant_q;
  reg [CL2_AXI_ID_W-1:0] aw_grant_id_q;
  wire [NBANK-1:0] aw_fire = aw_grant_q & bank_aw_valid;
  wire aw_take = |aw_fire;
  reg aw_take_bank;
  reg [CL2_LA_W-1:0] aw_take_line;
  wire [IDS-1:0] aw_alloc = aw_take ? id_bit(aw_grant_id_q) : {IDS{1'b0}};
  wire [IDS-1:0] write_free = ~write_valid_q & ~aw_alloc;
  wire [NBANK-1:0] aw_want;
  reg [NBANK-1:0] aw_grant_next;
  wire aw_room;

  always @* begin : aw_take_mux
    integer bank_index;
    aw_take_bank = 1'b0;
    aw_take_line = bank_aw_line[0+:CL2_LA_W];
    for (bank_index = 0; bank_index < NBANK; bank_index = bank_index + 1) begin
      if (aw_fire[bank_index]) begin
        aw_take_bank = bank_index[0];
        aw_take_line = bank_aw_line[bank_index*CL2_LA_W+:CL2_LA_W];
      end
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < NBANK; bank = bank + 1) begin : g_aw_want
      wire [IDS-1:0] line_match = write_match(bank_aw_line[bank*CL2_LA_W+:CL2_LA_W]);

      assign aw_want[bank] = bank_aw_valid[bank] && !aw_grant_q[bank] && !(|line_match);
    end

    if (NBANK > 1) begin : g_aw_two
      reg priority_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          priority_q <= 1'b0;
        end else if (|aw_grant_next) begin
          priority_q <= !aw_grant_next[1];
        end
      end

      always @* begin
        aw_grant_next = {NBANK{1'b0}};
        if (aw_room && (|write_free)) begin
          if (aw_want[1] && (!aw_want[0] || priority_q)) begin
            aw_grant_next[1] = 1'b1;
          end else if (aw_want[0]) begin
            aw_grant_next[0] = 1'b1;
          end
        end
      end
    end else begin : g_aw_one
      always @* begin
        aw_grant_next = aw_want & {NBANK{aw_room && (|write_free)}};
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_grant_q    <= {NBANK{1'b0}};
      aw_grant_id_q <= {CL2_AXI_ID_W{1'b0}};
    end else begin
      aw_grant_q    <= aw_grant_next;
      aw_grant_id_q <= first_set(write_free);
    end
  end

  assign axm_aw_ready = aw_grant_q;

  // WRITE TABLE UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= {IDS{1'b0}};
    end else begin
      write_valid_q <= (write_valid_q & ~b_free) | aw_alloc;
    end
  end

  always @(posedge clk) begin : write_table_fill
    integer entry;
    for (entry = 0; entry < IDS; entry = entry + 1) begin
      if (aw_alloc[entry]) begin
        write_line_q[entry] <= aw_take_line;
        write_bank_q[entry] <= aw_take_bank;
      end
    end
  end

  // WRITE FENCES
  // The writes recorded at a close include one allocated in that cycle and
  // leave out one freed by a B in that cycle.
  //
  // The error comes from the registered error report rather than the
  // recorded set, so a failed write of the scope answered before the close
  // still counts. Done therefore waits one cycle after the last B for the
  // report of that B.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NBANK*IDS-1:0] fence_pending;  // observed by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (bank = 0; bank < NBANK; bank = bank + 1) begin : g_fence
      reg armed_q;
      reg close_q;
      reg waiting_q;
      reg error_q;
      reg done_q;
      reg done_error_q;
      reg [CL2_LA_W-1:0] line_q;
      reg [CL2_LA_W-1:0] mask_q;
      reg [IDS-1:0] pending_q;
      reg [IDS-1:0] entry_hit;

      always @* begin : entry_compare
        integer entry;
        for (entry = 0; entry < IDS; entry = entry + 1) begin
          entry_hit[entry] = write_valid_q[entry] && (write_bank_q[entry] == bank[0])
              && (((write_line_q[entry] ^ line_q) & mask_q) == {CL2_LA_W{1'b0}});
        end
      end

      wire take_hit = aw_take && (aw_take_bank == bank[0])
          && (((aw_take_line ^ line_q) & mask_q) == {CL2_LA_W{1'b0}});
      wire [IDS-1:0] snapshot = (entry_hit & ~b_free) | (take_hit ? aw_alloc : {IDS{1'b0}});
      wire [CL2_BANK_ID_W-1:0] own_bank = BASE_BANK + bank[CL2_BANK_ID_W-1:0];
      wire error_hit = armed_q && err_valid_q && (err_bank_q == own_bank)
          && (((err_line_q ^ line_q) & mask_q) == {CL2_LA_W{1'b0}});
      wire drained = waiting_q && (pending_q == {IDS{1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          armed_q      <= 1'b0;
          close_q      <= 1'b0;
          waiting_q    <= 1'b0;
          error_q      <= 1'b0;
          done_q       <= 1'b0;
          done_error_q <= 1'b0;
          line_q       <= {CL2_LA_W{1'b0}};
          mask_q       <= {CL2_LA_W{1'b0}};
          pending_q    <= {IDS{1'b0}};
        end else begin
          close_q      <= mnt_fence_close[bank];
          done_q       <= drained;
          done_error_q <= error_q || error_hit;
          pending_q    <= close_q ? snapshot : (pending_q & ~b_free);

          if (mnt_fence_open[bank]) begin
            armed_q <= 1'b1;
            error_q <= 1'b0;
            line_q  <= mnt_fence_line;
            mask_q  <= mnt_fence_mask;
          end else if (drained) begin
            armed_q <= 1'b0;
          end else begin
            error_q <= error_q || error_hit;
          end

          if (close_q) begin
            waiting_q <= 1'b1;
          end else if (drained) begin
            waiting_q <= 1'b0;
          end
        end
      end

      assign fence_pending[bank*IDS+:IDS] = pending_q;
      assign axm_fence_done[bank] = done_q;
      assign axm_fence_err[bank] = done_error_q;
    end
  endgenerate

  // AW QUEUE
  // Two entries, head first, so AWVALID and its payload come from flops.
  // AWREADY shifts the queue and nothing else, so a grant is given only when
  // the queue has room even if the head does not leave.
  reg [1:0] awq_valid_q;
  reg [CL2_AXI_ID_W-1:0] awq_id_q[0:1];
  reg [CL2_LA_W-1:0] awq_line_q[0:1];
  wire awq_pop = awq_valid_q[0] && m_axi_awready;
  wire awq_into_tail = awq_pop ? awq_valid_q[1] : awq_valid_q[0];
  reg [1:0] awq_valid_next;

  always @* begin
    awq_valid_next = awq_pop ? {1'b0, awq_valid_q[1]} : awq_valid_q;
    if (aw_take) begin
      awq_valid_next[awq_into_tail] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awq_valid_q <= 2'b00;
    end else begin
      awq_valid_q <= awq_valid_next;
    end
  end

  always @(posedge clk) begin
    if (awq_pop) begin
      awq_id_q[0]   <= awq_id_q[1];
      awq_line_q[0] <= awq_line_q[1];
    end
    if (aw_take) begin
      awq_id_q[awq_into_tail]   <= aw_grant_id_q;
      awq_line_q[awq_into_tail] <= aw_take_line;
    end
  end

  assign m_axi_awvalid = awq_valid_q[0];
  assign m_axi_awid    = awq_id_q[0];
  assign m_axi_awaddr  = {awq_line_q[0], {CL2_OFFSET_W{1'b0}}};
  assign m_axi_awlen   = AXI_LEN_LINE;
  assign m_axi_awsize  = AXI_SIZE_BEAT;
  assign m_axi_awburst = CL2_AXI_INCR;
  assign m_axi_awcache = AXI_CACHE_MEM;
  assign m_axi_awprot  = AXI_PROT_MEM;

  // W ORDER
  // Banks in the order their AWs were taken. The bank at the head owns the
  // W channel until its last beat.
  reg order_bank_q[0:ORDER_DEPTH-1];
  reg [ORDER_PTR_W-1:0] order_read_q;
  reg [ORDER_PTR_W-1:0] order_write_q;
  reg [ORDER_COUNT_W-1:0] order_count_q;
  reg [NBANK-1:0] w_ready_q;
  wire [NBANK-1:0] w_fire = w_ready_q & bank_w_valid;
  wire w_take = |w_fire;
  reg w_take_last;
  reg [CL2_BEAT_W-1:0] w_take_data;
  wire order_pop = w_take && w_take_last;
  wire [ORDER_PTR_W-1:0] order_read_next = order_read_q + {{(ORDER_PTR_W - 1) {1'b0}}, order_pop};
  wire [ORDER_COUNT_W-1:0] order_count_next = order_count_q
      + {{(ORDER_COUNT_W - 1) {1'b0}}, aw_take} - {{(ORDER_COUNT_W - 1) {1'b0}}, order_pop};
  wire order_head_next = (aw_take && (order_read_next == order_write_q))
      ? aw_take_bank : order_bank_q[order_read_next];

  always @* begin : w_take_mux
    integer bank_index;
    w_take_last = 1'b0;
    w_take_data = bank_w_data[0+:CL2_BEAT_W];
    for (bank_index = 0; bank_index < NBANK; bank_index = bank_index + 1) begin
      if (w_fire[bank_index]) begin
        w_take_last = bank_w_last[bank_index];
        w_take_data = bank_w_data[bank_index*CL2_BEAT_W+:CL2_BEAT_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_read_q  <= {ORDER_PTR_W{1'b0}};
      order_write_q <= {ORDER_PTR_W{1'b0}};
      order_count_q <= {ORDER_COUNT_W{1'b0}};
    end else begin
      order_read_q  <= order_read_next;
      order_count_q <= order_count_next;
      if (aw_take) begin
        order_write_q <= order_write_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_take) begin
      order_bank_q[order_write_q] <= aw_take_bank;
    end
  end

  // W QUEUE
  // A ring of three beats. WREADY moves only the read pointer, and room is
  // judged as if no beat leaves, so three entries keep one beat per cycle.
  localparam integer WQ_DEPTH = 3;
  localparam [1:0] WQ_LAST = 2'd2;
  reg [1:0] wq_count_q;
  reg [1:0] wq_read_q;
  reg [1:0] wq_write_q;
  reg [CL2_BEAT_W-1:0] wq_data_q[0:WQ_DEPTH-1];
  reg [WQ_DEPTH-1:0] wq_last_q;
  wire wq_pop = m_axi_wvalid && m_axi_wready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_count_q <= 2'd0;
      wq_read_q  <= 2'd0;
      wq_write_q <= 2'd0;
    end else begin
      wq_count_q <= wq_count_q + {1'b0, w_take} - {1'b0, wq_pop};
      if (wq_pop) begin
        wq_read_q <= (wq_read_q == WQ_LAST) ? 2'd0 : wq_read_q + 2'd1;
      end
      if (w_take) begin
        wq_write_q <= (wq_write_q == WQ_LAST) ? 2'd0 : wq_write_q + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (w_take) begin
      wq_data_q[wq_write_q] <= w_take_data;
      wq_last_q[wq_write_q] <= w_take_last;
    end
  end

  // W AFTER AW
  // A W beat goes out only once the AW of its burst has been accepted on the
  // port. The count holds the bursts whose AW is out and whose last beat is
  // not.
  reg [AW_AHEAD_W-1:0] aw_ahead_q;
  wire aw_out = m_axi_awvalid && m_axi_awready;
  wire w_burst_out = m_axi_wvalid && m_axi_wready && m_axi_wlast;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ahead_q <= {AW_AHEAD_W{1'b0}};
    end else if (aw_out != w_burst_out) begin
      aw_ahead_q <= aw_out ? aw_ahead_q + 1'b1 : aw_ahead_q - 1'b1;
    end
  end

  assign m_axi_wvalid = (wq_count_q != 2'd0) && (aw_ahead_q != {AW_AHEAD_W{1'b0}});
  assign m_axi_wdata  = wq_data_q[wq_read_q];
  assign m_axi_wlast  = wq_last_q[wq_read_q];
  assign m_axi_wstrb  = AXI_STRB_ALL;

  // W READY
  // Registered, so it is only given when the W queue has a free entry
  // whatever WREADY does in the next cycle.
  wire wq_room_next = ({1'b0, wq_count_q} + {2'b00, w_take}) < WQ_DEPTH[2:0];

  generate
    for (bank = 0; bank < NBANK; bank = bank + 1) begin : g_w_ready
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          w_ready_q[bank] <= 1'b0;
        end else begin
          w_ready_q[bank] <= wq_room_next && (order_count_next != {ORDER_COUNT_W{1'b0}})
              && (order_head_next == bank[0]);
        end
      end
    end
  endgenerate

  assign axm_w_ready = w_ready_q;
  assign aw_room = !(awq_valid_q[1] || (awq_valid_q[0] && aw_take))
      && (order_count_next != ORDER_FULL);

  // READ IDS
  // A read's ID is its bank and MSHR, so an R beat is routed from its ID
  // alone. An MSHR has at most one fill outstanding, which keeps the IDs
  // unique.
  wire ar_load;

  // AR QUEUES
  // Each bank has two entries, head first. An entry records at capture the
  // outstanding writes to its line and is not issued until all their Bs
  // have arrived. Later writes never block it. While the head waits, the
  // tail may go first once its own wait set is empty. A tail of the head's
  // line always waits on the head's writes too, so ARs to one line keep
  // their order.
  //
  // A request that finds its queue empty may go straight into the output
  // queue in the cycle it arrives. Otherwise it is captured like any other
  // request and loaded later.
  wire [NBANK-1:0] ar_push = bank_ar_valid & axm_ar_ready;
  wire [NBANK-1:0] ar_eligible;
  wire [NBANK*CL2_LA_W-1:0] arq_head_line;
  wire [NBANK-1:0] arq_head_half;
  wire [NBANK*CL2_MSHR_W-1:0] arq_head_mshr;
  reg [NBANK-1:0] ar_pop;
  reg [NBANK-1:0] ar_ready_q;

  generate
    for (bank = 0; bank < NBANK; bank = bank + 1) begin : g_arq
      wire [CL2_LA_W-1:0] in_line = bank_ar_line[bank*CL2_LA_W+:CL2_LA_W];
      wire in_half = bank_ar_half[bank];
      wire [CL2_MSHR_W-1:0] in_mshr = bank_ar_mshr[bank*CL2_MSHR_W+:CL2_MSHR_W];
      wire [IDS-1:0] in_match = write_match(in_line);
      wire in_behind_take = aw_take && (aw_take_line == in_line);
      wire [IDS-1:0] in_wait = (in_match | (in_behind_take ? aw_alloc : {IDS{1'b0}})) & ~b_free;
      reg [1:0] valid_q;
      reg blocked_q;  // head waits for a B
      reg tail_blocked_q;
      reg [IDS-1:0] wait_q[0:1];
      reg [CL2_LA_W-1:0] line_q[0:1];
      reg [1:0] half_q;
      reg [CL2_MSHR_W-1:0] mshr_q[0:1];
      reg [1:0] valid_next;
      reg [IDS-1:0] wait_next[0:1];
      wire bypass = !valid_q[0];
      wire tail_first = blocked_q && valid_q[1] && !tail_blocked_q;
      wire pop = ar_pop[bank] && !bypass && !tail_first;
      wire pop_tail = ar_pop[bank] && tail_first;
      wire push = ar_push[bank] && !(ar_pop[bank] && bypass);
      wire into_tail = pop ? valid_q[1] : valid_q[0];

      // The wait sets are reduced for every candidate before the pop is
      // known, so BID reaches the blocked flags through one reduction only.
      wire head_busy = |(wait_q[0] & ~b_free);
      wire tail_busy = |(wait_q[1] & ~b_free);
      wire in_busy = |in_wait;
      wire blocked_next = (push && !into_tail) ? in_busy : (pop ? tail_busy : head_busy);
      wire tail_blocked_next = (push && into_tail) ? in_busy : tail_busy;

      always @* begin
        valid_next   = pop ? {1'b0, valid_q[1]} : valid_q;
        wait_next[0] = (pop ? wait_q[1] : wait_q[0]) & ~b_free;
        wait_next[1] = wait_q[1] & ~b_free;
        if (pop_tail) begin
          valid_next[1] = 1'b0;
        end
        if (push) begin
          valid_next[into_tail] = 1'b1;
          wait_next[into_tail]  = in_wait;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q          <= 2'b00;
          blocked_q        <= 1'b0;
          tail_blocked_q   <= 1'b0;
          wait_q[0]        <= {IDS{1'b0}};
          wait_q[1]        <= {IDS{1'b0}};
          ar_ready_q[bank] <= 1'b0;
        end else begin
          valid_q          <= valid_next;
          wait_q[0]        <= wait_next[0];
          wait_q[1]        <= wait_next[1];
          blocked_q        <= blocked_next;
          tail_blocked_q   <= tail_blocked_next;
          ar_ready_q[bank] <= !valid_next[1];
        end
      end

      always @(posedge clk) begin
        if (pop) begin
          line_q[0] <= line_q[1];
          half_q[0] <= half_q[1];
          mshr_q[0] <= mshr_q[1];
        end
        if (push) begin
          line_q[into_tail] <= in_line;
          half_q[into_tail] <= in_half;
          mshr_q[into_tail] <= in_mshr;
        end
      end

      assign ar_eligible[bank] = bypass ? (ar_push[bank] && !in_busy) : (!blocked_q || tail_first);
      assign arq_head_line[bank*CL2_LA_W+:CL2_LA_W] = bypass ? in_line :
          tail_first ? line_q[1] : line_q[0];
      assign arq_head_half[bank] = bypass ? in_half : tail_first ? half_q[1] : half_q[0];
      assign arq_head_mshr[bank*CL2_MSHR_W+:CL2_MSHR_W] = bypass ? in_mshr :
          tail_first ? mshr_q[1] : mshr_q[0];
    end
  endgenerate

  assign axm_ar_ready = ar_ready_q;

  // AR SELECT
  wire ar_select;

  generate
    if (NBANK > 1) begin : g_ar_two
      reg priority_q;

      assign ar_select = ar_eligible[1] && (!ar_eligible[0] || priority_q);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          priority_q <= 1'b0;
        end else if (ar_load) begin
          priority_q <= !ar_select;
        end
      end
    end else begin : g_ar_one
      assign ar_select = 1'b0;
    end
  endgenerate

  wire [CL2_LA_W-1:0] ar_line = arq_head_line[ar_select*CL2_LA_W+:CL2_LA_W];
  wire ar_half = arq_head_half[ar_select];
  wire [CL2_MSHR_W-1:0] ar_mshr = arq_head_mshr[ar_select*CL2_MSHR_W+:CL2_MSHR_W];

  // AR OUTPUT QUEUE
  // Two entries, head first, so ARVALID, ARID and ARADDR come from flops.
  // ARREADY shifts the queue and nothing else. A request is loaded while
  // the queue holds at most one entry, which keeps one AR per cycle.
  reg [1:0] arq_out_valid_q;
  reg [CL2_AXI_ID_W-1:0] arq_out_id_q[0:1];
  reg [CL2_LA_W-1:0] arq_out_line_q[0:1];
  reg [1:0] arq_out_half_q;
  wire ar_fire = arq_out_valid_q[0] && m_axi_arready;
  wire arq_out_into_tail = ar_fire ? arq_out_valid_q[1] : arq_out_valid_q[0];
  wire [CL2_AXI_ID_W-1:0] ar_id;
  reg [1:0] arq_out_valid_next;

  generate
    if (NBANK > 1) begin : g_id_two
      assign ar_id = {ar_select, ar_mshr};
    end else begin : g_id_one
      assign ar_id = {1'b0, ar_mshr};
    end
  endgenerate

  assign ar_load = !arq_out_valid_q[1] && (|ar_eligible);

  always @* begin : ar_pop_decode
    integer bank_index;
    for (bank_index = 0; bank_index < NBANK; bank_index = bank_index + 1) begin
      ar_pop[bank_index] = ar_load && (ar_select == bank_index[0]);
    end
  end

  always @* begin
    arq_out_valid_next = ar_fire ? {1'b0, arq_out_valid_q[1]} : arq_out_valid_q;
    if (ar_load) begin
      arq_out_valid_next[arq_out_into_tail] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arq_out_valid_q <= 2'b00;
    end else begin
      arq_out_valid_q <= arq_out_valid_next;
    end
  end

  always @(posedge clk) begin
    if (ar_fire) begin
      arq_out_id_q[0]   <= arq_out_id_q[1];
      arq_out_line_q[0] <= arq_out_line_q[1];
      arq_out_half_q[0] <= arq_out_half_q[1];
    end
    if (ar_load) begin
      arq_out_id_q[arq_out_into_tail]   <= ar_id;
      arq_out_line_q[arq_out_into_tail] <= ar_line;
      arq_out_half_q[arq_out_into_tail] <= ar_half;
    end
  end

  assign m_axi_arvalid = arq_out_valid_q[0];
  assign m_axi_arid    = arq_out_id_q[0];
  assign m_axi_araddr  = {arq_out_line_q[0], arq_out_half_q[0], {(CL2_OFFSET_W - 1) {1'b0}}};
  assign m_axi_arlen   = AXI_LEN_LINE;
  assign m_axi_arsize  = AXI_SIZE_BEAT;
  assign m_axi_arburst = CL2_AXI_WRAP;
  assign m_axi_arcache = AXI_CACHE_MEM;
  assign m_axi_arprot  = AXI_PROT_MEM;

  // CRITICAL HALF PER READ
  // A WRAP burst starts at the critical half, so beat 0 carries it and the
  // last beat the other half.
  reg [IDS-1:0] id_half_q;

  always @(posedge clk) begin
    if (ar_load) begin
      id_half_q[ar_id] <= ar_half;
    end
  end

  // R TO THE BANKS
  wire r_error = (r_resp_q == CL2_AXI_SLVERR) || (r_resp_q == CL2_AXI_DECERR);
  wire r_decode_error = r_resp_q == CL2_AXI_DECERR;
  wire r_half = id_half_q[r_id_q] ^ r_last_q;

  generate
    for (bank = 0; bank < NBANK; bank = bank + 1) begin : g_r_out
      if (NBANK > 1) begin : g_route
        assign axm_r_valid[bank] = r_valid_q && (r_id_q[CL2_MSHR_W] == bank[0]);
      end else begin : g_single
        assign axm_r_valid[bank] = r_valid_q;
      end
      assign axm_r_mshr[bank*CL2_MSHR_W+:CL2_MSHR_W] = r_id_q[CL2_MSHR_W-1:0];
      assign axm_r_half[bank] = r_half;
      assign axm_r_last[bank] = r_last_q;
      assign axm_r_err[bank] = r_error;
      assign axm_r_dec[bank] = r_decode_error;
      assign axm_r_data[bank*CL2_BEAT_W+:CL2_BEAT_W] = r_data_q;
    end
  endgenerate

endmodule
