// I/O slave port that answers every burst with DECERR.
module cl2_io_decerr (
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
    io_axi_awlock,
    io_axi_awcache,
    io_axi_awprot,
    io_axi_wvalid,
    io_axi_wready,
    io_axi_wdata,
    io_axi_wstrb,
    io_axi_wlast,
    io_axi_bvalid,
    io_axi_bready,
    io_axi_bid,
    io_axi_bresp,
    io_axi_arvalid,
    io_axi_arready,
    io_axi_arid,
    io_axi_araddr,
    io_axi_arlen,
    io_axi_arsize,
    io_axi_arburst,
    io_axi_arlock,
    io_axi_arcache,
    io_axi_arprot,
    io_axi_rvalid,
    io_axi_rready,
    io_axi_rid,
    io_axi_rdata,
    io_axi_rresp,
    io_axi_rlast
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are unused here
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer AXI_LEN_W = 8;
  localparam integer AXI_SIZE_W = 3;
  localparam integer AXI_BURST_W = 2;
  localparam integer AXI_CACHE_W = 4;
  localparam integer AXI_PROT_W = 3;
  localparam integer AXI_RESP_W = 2;

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire ctl_init_done;

  input wire io_axi_awvalid;
  output wire io_axi_awready;
  input wire [CL2_IO_ID_W-1:0] io_axi_awid;
  /* verilator lint_off UNUSEDSIGNAL */  // the responder ignores the address and attributes
  input wire [CL2_PA_W-1:0] io_axi_awaddr;
  input wire [AXI_LEN_W-1:0] io_axi_awlen;
  input wire [AXI_SIZE_W-1:0] io_axi_awsize;
  input wire [AXI_BURST_W-1:0] io_axi_awburst;
  input wire io_axi_awlock;
  input wire [AXI_CACHE_W-1:0] io_axi_awcache;
  input wire [AXI_PROT_W-1:0] io_axi_awprot;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire io_axi_wvalid;
  output wire io_axi_wready;
  /* verilator lint_off UNUSEDSIGNAL */  // write data is dropped
  input wire [CL2_BEAT_W-1:0] io_axi_wdata;
  input wire [CL2_BEAT_W/8-1:0] io_axi_wstrb;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire io_axi_wlast;
  output wire io_axi_bvalid;
  input wire io_axi_bready;
  output wire [CL2_IO_ID_W-1:0] io_axi_bid;
  output wire [AXI_RESP_W-1:0] io_axi_bresp;
  input wire io_axi_arvalid;
  output wire io_axi_arready;
  input wire [CL2_IO_ID_W-1:0] io_axi_arid;
  /* verilator lint_off UNUSEDSIGNAL */  // the responder ignores the address and attributes
  input wire [CL2_PA_W-1:0] io_axi_araddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [AXI_LEN_W-1:0] io_axi_arlen;
  /* verilator lint_off UNUSEDSIGNAL */  // the responder ignores the address and attributes
  input wire [AXI_SIZE_W-1:0] io_axi_arsize;
  input wire [AXI_BURST_W-1:0] io_axi_arburst;
  input wire io_axi_arlock;
  input wire [AXI_CACHE_W-1:0] io_axi_arcache;
  input wire [AXI_PROT_W-1:0] io_axi_arprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire io_axi_rvalid;
  input wire io_axi_rready;
  output wire [CL2_IO_ID_W-1:0] io_axi_rid;
  output wire [CL2_BEAT_W-1:0] io_axi_rdata;
  output wire [AXI_RESP_W-1:0] io_axi_rresp;
  output wire io_axi_rlast;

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

  // WRITE CHANNEL
  // One burst at a time: address, then data up to WLAST, then the response.
  localparam [1:0] WRITE_ADDR = 2'd0;
  localparam [1:0] WRITE_DATA = 2'd1;
  localparam [1:0] WRITE_RESP = 2'd2;

  reg [1:0] write_state_q;
  reg [CL2_IO_ID_W-1:0] write_id_q;
  wire aw_fire = io_axi_awvalid && io_axi_awready;
  wire w_fire = io_axi_wvalid && io_axi_wready;
  wire b_fire = io_axi_bvalid && io_axi_bready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_state_q <= WRITE_ADDR;
    end else begin
      case (write_state_q)
        WRITE_ADDR: begin
          if (aw_fire) begin
            write_state_q <= WRITE_DATA;
          end
        end
        WRITE_DATA: begin
          if (w_fire && io_axi_wlast) begin
            write_state_q <= WRITE_RESP;
          end
        end
        WRITE_RESP: begin
          if (b_fire) begin
            write_state_q <= WRITE_ADDR;
          end
        end
        default: begin
          write_state_q <= WRITE_ADDR;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (aw_fire) begin
      write_id_q <= io_axi_awid;
    end
  end

  assign io_axi_awready = (write_state_q == WRITE_ADDR) && open_q;
  assign io_axi_wready  = (write_state_q == WRITE_DATA);
  assign io_axi_bvalid  = (write_state_q == WRITE_RESP);
  assign io_axi_bid     = write_id_q;
  assign io_axi_bresp   = CL2_AXI_DECERR;

  // READ CHANNEL
  reg read_busy_q;
  reg [CL2_IO_ID_W-1:0] read_id_q;
  reg [AXI_LEN_W-1:0] read_left_q;  // beats after the current one
  wire ar_fire = io_axi_arvalid && io_axi_arready;
  wire r_fire = io_axi_rvalid && io_axi_rready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_busy_q <= 1'b0;
      read_left_q <= {AXI_LEN_W{1'b0}};
    end else if (ar_fire) begin
      read_busy_q <= 1'b1;
      read_left_q <= io_axi_arlen;
    end else if (r_fire) begin
      read_busy_q <= (read_left_q != {AXI_LEN_W{1'b0}});
      read_left_q <= read_left_q - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (ar_fire) begin
      read_id_q <= io_axi_arid;
    end
  end

  assign io_axi_arready = !read_busy_q && open_q;
  assign io_axi_rvalid  = read_busy_q;
  assign io_axi_rid     = read_id_q;
  assign io_axi_rdata   = {CL2_BEAT_W{1'b0}};
  assign io_axi_rresp   = CL2_AXI_DECERR;
  assign io_axi_rlast   = (read_left_q == {AXI_LEN_W{1'b0}});

endmodule
