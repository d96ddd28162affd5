// Functional coverage of an AXI master port: memory responses and reset.
module cl2_axi_master_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       arvalid,
    input logic       arready,
    input logic       rvalid,
    input logic       rready,
    input logic       rlast,
    input logic [1:0] rresp,
    input logic       awvalid,
    input logic       awready,
    input logic       bvalid,
    input logic       bready,
    input logic [1:0] bresp
);

  covergroup cg_axm_resp with function sample (logic write, logic last, logic [1:0] resp);
    cp_channel: coverpoint {
      write, last
    } {
      bins r_first = {2'b00}; bins r_last = {2'b01}; bins b = {2'b11};
    }
    cp_resp: coverpoint resp {
      bins okay = {2'd0}; bins exokay = {2'd1}; bins slverr = {2'd2}; bins decerr = {2'd3};
    }
    x_channel_resp: cross cp_channel, cp_resp{
      // Memory answers EXOKAY only to exclusive accesses, and the L2 issues
      // none. The memory models of the testbenches never send it.
      ignore_bins r_first_exokay = binsof (cp_channel.r_first) && binsof (cp_resp.exokay);
      ignore_bins r_last_exokay = binsof (cp_channel.r_last) && binsof (cp_resp.exokay);
      ignore_bins b_exokay = binsof (cp_channel.b) && binsof (cp_resp.exokay);
    }
  endgroup

  cg_axm_resp u_resp = new();

  logic [7:0] reads_open;
  logic [7:0] writes_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open  <= '0;
      writes_open <= '0;
    end else begin
      if (rvalid && rready) u_resp.sample(1'b0, rlast, rresp);
      if (bvalid && bready) u_resp.sample(1'b1, 1'b1, bresp);
      reads_open  <= reads_open + 8'(arvalid && arready) - 8'(rvalid && rready && rlast);
      writes_open <= writes_open + 8'(awvalid && awready) - 8'(bvalid && bready);
    end
  end

  // RESET IN MID-TRAFFIC
  logic rst_q;
  logic [1:0] busy_q;

  covergroup cg_axm_reset with function sample (logic [1:0] busy);
    cp_reads: coverpoint busy[0] {bins busy = {1};}
    cp_writes: coverpoint busy[1] {bins busy = {1};}
  endgroup

  cg_axm_reset u_reset = new();

  initial rst_q = 1'b0;

  always @(posedge clk) begin
    rst_q  <= rst_n;
    busy_q <= rst_n ? {writes_open != 8'd0, reads_open != 8'd0} : 2'd0;
    if (rst_q && !rst_n) u_reset.sample(busy_q);
  end

endmodule

bind cl2_axi_master cl2_axi_master_cov u_cl2_axi_master_cov (
    .clk    (clk),
    .rst_n  (rst_n),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .rvalid (m_axi_rvalid),
    .rready (m_axi_rready),
    .rlast  (m_axi_rlast),
    .rresp  (m_axi_rresp),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .bvalid (m_axi_bvalid),
    .bready (m_axi_bready),
    .bresp  (m_axi_bresp)
);
