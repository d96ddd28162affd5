// Functional coverage of the I/O slave port, sampled at its AXI channels.
module cl2_io_cov (
    input logic        clk,
    input logic        rst_n,
    input logic        ctl_init_done,
    input logic        awvalid,
    input logic        awready,
    input logic [ 5:0] awid,
    input logic [43:0] awaddr,
    input logic [ 7:0] awlen,
    input logic [ 2:0] awsize,
    input logic [ 1:0] awburst,
    input logic        wvalid,
    input logic        wready,
    input logic [31:0] wstrb,
    input logic        wlast,
    input logic        bvalid,
    input logic        bready,
    input logic [ 5:0] bid,
    input logic [ 1:0] bresp,
    input logic        arvalid,
    input logic        arready,
    input logic [ 5:0] arid,
    input logic [43:0] araddr,
    input logic [ 7:0] arlen,
    input logic [ 2:0] arsize,
    input logic [ 1:0] arburst,
    input logic        rvalid,
    input logic        rready,
    input logic [ 5:0] rid,
    input logic [ 1:0] rresp,
    input logic        rlast
);

  localparam logic [1:0] BURST_FIXED = 2'd0;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [1:0] BURST_WRAP = 2'd2;
  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;

  localparam logic [1:0] ALIGN_LINE = 2'd0;
  localparam logic [1:0] ALIGN_SIZE = 2'd1;
  localparam logic [1:0] ALIGN_NONE = 2'd2;

  function automatic logic [1:0] align_of(input logic [43:0] addr, input logic [2:0] size);
    logic [5:0] low;
    low = addr[5:0];
    if (low == 6'd0) return ALIGN_LINE;
    if (size > 3'd5 || (low & ((6'd1 << size) - 6'd1)) != 6'd0) return ALIGN_NONE;
    return ALIGN_SIZE;
  endfunction

  // BURST SHAPES
  covergroup cg_io_burst with function sample (logic write, logic [1:0] burst, logic [2:0] size);
    cp_dir: coverpoint write {bins read = {0}; bins write = {1};}
    cp_burst: coverpoint burst {
      bins fixed = {BURST_FIXED};
      bins incr = {BURST_INCR};
      bins wrap = {BURST_WRAP};
      bins reserved = {2'd3};
    }
    cp_size: coverpoint size {bins narrow = {[0 : 4]}; bins full = {5}; bins oversize = {[6 : 7]};}
    x_dir_burst_size: cross cp_dir, cp_burst, cp_size;
  endgroup

  covergroup cg_io_incr with function sample (
      logic write, logic [7:0] len, logic [1:0] align, logic cross_4k
  );
    cp_dir: coverpoint write {bins read = {0}; bins write = {1};}
    cp_len: coverpoint len {
      bins one = {0};
      bins two = {1};
      bins short_len = {[2 : 15]};
      bins long_len = {[16 : 254]};
      bins max_len = {255};
    }
    cp_align: coverpoint align {
      bins line = {ALIGN_LINE}; bins size = {ALIGN_SIZE}; bins none = {ALIGN_NONE};
    }
    cp_4k: coverpoint cross_4k {bins in_page = {0}; bins crossing = {1};}
    x_dir_len_align: cross cp_dir, cp_len, cp_align;
    x_dir_4k: cross cp_dir, cp_4k;
  endgroup

  covergroup cg_io_wrap with function sample (logic write, logic [7:0] len, logic aligned);
    cp_dir: coverpoint write {bins read = {0}; bins write = {1};}
    cp_len: coverpoint len {
      bins two = {1};
      bins four = {3};
      bins eight = {7};
      bins sixteen = {15};
      bins other = {0, 2, [4 : 6], [8 : 14], [16 : 255]};
    }
    cp_aligned: coverpoint aligned {bins unaligned = {0}; bins aligned = {1};}
    x_dir_len_aligned: cross cp_dir, cp_len, cp_aligned;
  endgroup

  // An ID is reused when a burst with that ID is still open.
  covergroup cg_io_id with function sample (logic write, logic reused);
    cp_dir: coverpoint write {bins read = {0}; bins write = {1};}
    cp_reused: coverpoint reused {bins fresh = {0}; bins reused = {1};}
    x_dir_reused: cross cp_dir, cp_reused;
  endgroup

  // Full-line, partial and empty lines of a write, counted per W beat pair
  covergroup cg_io_strobe with function sample (logic [1:0] kind);
    cp_beat: coverpoint kind {bins none = {2'd0}; bins partial = {2'd1}; bins full = {2'd2};}
  endgroup

  covergroup cg_io_resp with function sample (logic write, logic [1:0] resp);
    cp_dir: coverpoint write {bins read = {0}; bins write = {1};}
    cp_resp: coverpoint resp {
      bins okay = {RESP_OKAY}; bins slverr = {RESP_SLVERR}; bins decerr = {RESP_DECERR};
    }
    x_dir_resp: cross cp_dir, cp_resp;
  endgroup

  // Address channels held back after initialization: every slot is taken.
  covergroup cg_io_limits with function sample (logic read_full, logic write_full);
    cp_read_slots_full: coverpoint read_full {bins full = {1};}
    cp_write_slots_full: coverpoint write_full {bins full = {1};}
  endgroup

  cg_io_burst u_burst = new();
  cg_io_incr u_incr = new();
  cg_io_wrap u_wrap = new();
  cg_io_id u_id = new();
  cg_io_strobe u_strobe = new();
  cg_io_resp u_resp = new();
  cg_io_limits u_limits = new();

  logic [7:0] rd_open[64];
  logic [7:0] wr_open[64];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < 64; id++) begin
        rd_open[id] <= '0;
        wr_open[id] <= '0;
      end
    end else begin
      if (arvalid && arready) begin
        u_burst.sample(1'b0, arburst, arsize);
        if (arburst == BURST_INCR)
          u_incr.sample(1'b0, arlen, align_of(araddr, arsize),
                        32'(araddr[11:0]) + ((32'(arlen) + 1) << arsize) > 32'd4096);
        if (arburst == BURST_WRAP)
          u_wrap.sample(1'b0, arlen, align_of(araddr, arsize) != ALIGN_NONE);
        u_id.sample(1'b0, rd_open[arid] != 8'd0);
      end
      if (awvalid && awready) begin
        u_burst.sample(1'b1, awburst, awsize);
        if (awburst == BURST_INCR)
          u_incr.sample(1'b1, awlen, align_of(awaddr, awsize),
                        32'(awaddr[11:0]) + ((32'(awlen) + 1) << awsize) > 32'd4096);
        if (awburst == BURST_WRAP)
          u_wrap.sample(1'b1, awlen, align_of(awaddr, awsize) != ALIGN_NONE);
        u_id.sample(1'b1, wr_open[awid] != 8'd0);
      end
      if (wvalid && wready) u_strobe.sample(wstrb == 32'd0 ? 2'd0 : (wstrb == '1 ? 2'd2 : 2'd1));
      if (rvalid && rready && rlast) u_resp.sample(1'b0, rresp);
      if (bvalid && bready) u_resp.sample(1'b1, bresp);
      if (ctl_init_done) u_limits.sample(arvalid && !arready, awvalid && !awready);

      for (int id = 0; id < 64; id++) begin
        rd_open[id] <= rd_open[id] + 8'(arvalid && arready && arid == 6'(id)) -
            8'(rvalid && rready && rlast && rid == 6'(id));
        wr_open[id] <= wr_open[id] + 8'(awvalid && awready && awid == 6'(id)) -
            8'(bvalid && bready && bid == 6'(id));
      end
    end
  end

  // RESET IN MID-TRAFFIC
  logic rst_q;
  logic [1:0] busy_q;
  logic rd_any;
  logic wr_any;

  always_comb begin
    rd_any = 1'b0;
    wr_any = 1'b0;
    for (int id = 0; id < 64; id++) begin
      if (rd_open[id] != 8'd0) rd_any = 1'b1;
      if (wr_open[id] != 8'd0) wr_any = 1'b1;
    end
  end

  covergroup cg_io_reset with function sample (logic [1:0] busy);
    cp_reads: coverpoint busy[0] {bins busy = {1};}
    cp_writes: coverpoint busy[1] {bins busy = {1};}
  endgroup

  cg_io_reset u_reset = new();

  initial rst_q = 1'b0;

  always @(posedge clk) begin
    rst_q  <= rst_n;
    busy_q <= rst_n ? {wr_any, rd_any} : 2'd0;
    if (rst_q && !rst_n) u_reset.sample(busy_q);
  end

endmodule

bind cl2_io_port cl2_io_cov u_cl2_io_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .ctl_init_done(ctl_init_done),
    .awvalid      (io_axi_awvalid),
    .awready      (io_axi_awready),
    .awid         (io_axi_awid),
    .awaddr       (io_axi_awaddr),
    .awlen        (io_axi_awlen),
    .awsize       (io_axi_awsize),
    .awburst      (io_axi_awburst),
    .wvalid       (io_axi_wvalid),
    .wready       (io_axi_wready),
    .wstrb        (io_axi_wstrb),
    .wlast        (io_axi_wlast),
    .bvalid       (io_axi_bvalid),
    .bready       (io_axi_bready),
    .bid          (io_axi_bid),
    .bresp        (io_axi_bresp),
    .arvalid      (io_axi_arvalid),
    .arready      (io_axi_arready),
    .arid         (io_axi_arid),
    .araddr       (io_axi_araddr),
    .arlen        (io_axi_arlen),
    .arsize       (io_axi_arsize),
    .arburst      (io_axi_arburst),
    .rvalid       (io_axi_rvalid),
    .rready       (io_axi_rready),
    .rid          (io_axi_rid),
    .rresp        (io_axi_rresp),
    .rlast        (io_axi_rlast)
);
