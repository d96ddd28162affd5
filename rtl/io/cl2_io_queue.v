// AR, AW and W input queues of the I/O port, closed until initialization is done.
module cl2_io_queue (
    clk,
    rst_n,
    ctl_init_done,
    io_axi_awvalid,
    io_axi_awready,
    io_axi_awid,
    io_axi_awaddr,
    io_axi_awlen,
    io_axi_awsize,
    io_axi_awburst,
    io_axi_wvalid,
    io_axi_wready,
    io_axi_wdata,
    io_axi_wstrb,
    io_axi_arvalid,
    io_axi_arready,
    io_axi_arid,
    io_axi_araddr,
    io_axi_arlen,
    io_axi_arsize,
    io_axi_arburst,
    ar_hold,
    ar_in_take,
    ar_valid,
    ar_id,
    ar_addr,
    ar_len,
    ar_size,
    ar_burst,
    ar_pop,
    aw_valid,
    aw_id,
    aw_addr,
    aw_len,
    aw_size,
    aw_burst,
    aw_pop,
    w_valid,
    w_data,
    w_strb,
    w_pop
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, each unit uses a few
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer AXI_LEN_W = 8;
  localparam integer AXI_SIZE_W = 3;
  localparam integer AXI_BURST_W = 2;
  localparam integer STRB_W = CL2_BEAT_W / 8;
  localparam integer ADDR_Q_W = CL2_IO_ID_W + CL2_PA_W + AXI_LEN_W + AXI_SIZE_W + AXI_BURST_W;
  localparam integer W_Q_W = CL2_BEAT_W + STRB_W;
  localparam integer QUEUE_DEPTH = 2;
  localparam integer QUEUE_COUNT_W = 2;

  input wire clk;
  input wire rst_n;
  input wire ctl_init_done;

  // AXI ADDRESS AND WRITE DATA
  input wire io_axi_awvalid;
  output wire io_axi_awready;
  input wire [CL2_IO_ID_W-1:0] io_axi_awid;
  input wire [CL2_PA_W-1:0] io_axi_awaddr;
  input wire [AXI_LEN_W-1:0] io_axi_awlen;
  input wire [AXI_SIZE_W-1:0] io_axi_awsize;
  input wire [AXI_BURST_W-1:0] io_axi_awburst;
  input wire io_axi_wvalid;
  output wire io_axi_wready;
  input wire [CL2_BEAT_W-1:0] io_axi_wdata;
  input wire [STRB_W-1:0] io_axi_wstrb;
  input wire io_axi_arvalid;
  output wire io_axi_arready;
  input wire [CL2_IO_ID_W-1:0] io_axi_arid;
  input wire [CL2_PA_W-1:0] io_axi_araddr;
  input wire [AXI_LEN_W-1:0] io_axi_arlen;
  input wire [AXI_SIZE_W-1:0] io_axi_arsize;
  input wire [AXI_BURST_W-1:0] io_axi_arburst;

  // AR TO THE READ HALF
  input wire ar_hold;
  output wire ar_in_take;
  output wire ar_valid;
  output wire [CL2_IO_ID_W-1:0] ar_id;
  output wire [CL2_PA_W-1:0] ar_addr;
  output wire [AXI_LEN_W-1:0] ar_len;
  output wire [AXI_SIZE_W-1:0] ar_size;
  output wire [AXI_BURST_W-1:0] ar_burst;
  input wire ar_pop;

  // AW AND W TO THE WRITE HALF
  output wire aw_valid;
  output wire [CL2_IO_ID_W-1:0] aw_id;
  output wire [CL2_PA_W-1:0] aw_addr;
  output wire [AXI_LEN_W-1:0] aw_len;
  output wire [AXI_SIZE_W-1:0] aw_size;
  output wire [AXI_BURST_W-1:0] aw_burst;
  input wire aw_pop;
  output wire w_valid;
  output wire [CL2_BEAT_W-1:0] w_data;
  output wire [STRB_W-1:0] w_strb;
  input wire w_pop;

  wire ar_ready;
  wire ar_queued;
  wire ar_direct;
  wire [ADDR_Q_W-1:0] ar_in_entry;
  wire [ADDR_Q_W-1:0] ar_queue_entry;
  wire [ADDR_Q_W-1:0] ar_entry;
  wire aw_ready;
  wire [ADDR_Q_W-1:0] aw_entry;
  wire w_ready;
  wire [W_Q_W-1:0] w_entry;
  /* verilator lint_off UNUSEDSIGNAL */  // queue fill is not needed
  wire [QUEUE_COUNT_W-1:0] ar_count;
  wire [QUEUE_COUNT_W-1:0] aw_count;
  wire [QUEUE_COUNT_W-1:0] w_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // OPEN AFTER INIT
  // A local flop, so the readies are low in reset whatever drives
  // ctl_init_done.
  reg open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= ctl_init_done;
    end
  end

  // READIES
  assign io_axi_arready = ar_ready && open_q && !ar_hold;
  assign ar_in_take = io_axi_arvalid && io_axi_arready;
  assign ar_in_entry = {io_axi_arid, io_axi_araddr, io_axi_arlen, io_axi_arsize, io_axi_arburst};
  assign io_axi_awready = aw_ready && open_q;
  assign io_axi_wready = w_ready && open_q;

  // An AR that finds its queue empty is offered to the read half in its
  // handshake cycle and queued only if it is not taken. The cycle saved
  // lets two lines waiting for one bank keep that bank busy.
  assign ar_direct = !ar_queued;
  assign ar_valid = ar_queued || ar_in_take;
  assign ar_entry = ar_queued ? ar_queue_entry : ar_in_entry;

  // QUEUES
  cl2_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(ADDR_Q_W)
  ) u_ar_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_in_take && !(ar_direct && ar_pop)),
      .in_ready (ar_ready),
      .in_data  (ar_in_entry),
      .out_valid(ar_queued),
      .out_ready(ar_pop && ar_queued),
      .out_data (ar_queue_entry),
      .count    (ar_count)
  );

  cl2_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(ADDR_Q_W)
  ) u_aw_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (io_axi_awvalid && open_q),
      .in_ready (aw_ready),
      .in_data  ({io_axi_awid, io_axi_awaddr, io_axi_awlen, io_axi_awsize, io_axi_awburst}),
      .out_valid(aw_valid),
      .out_ready(aw_pop),
      .out_data (aw_entry),
      .count    (aw_count)
  );

  cl2_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(W_Q_W)
  ) u_w_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (io_axi_wvalid && open_q),
      .in_ready (w_ready),
      .in_data  ({io_axi_wdata, io_axi_wstrb}),
      .out_valid(w_valid),
      .out_ready(w_pop),
      .out_data (w_entry),
      .count    (w_count)
  );

  assign {ar_id, ar_addr, ar_len, ar_size, ar_burst} = ar_entry;
  assign {aw_id, aw_addr, aw_len, aw_size, aw_burst} = aw_entry;
  assign {w_data, w_strb} = w_entry;

endmodule
