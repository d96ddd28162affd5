// Assertions for cl2_io_decerr.
module cl2_io_decerr_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       ctl_init_done,
    input logic       awvalid,
    input logic       awready,
    input logic [5:0] awid,
    input logic       wvalid,
    input logic       wready,
    input logic       wlast,
    input logic       bvalid,
    input logic       bready,
    input logic [5:0] bid,
    input logic [1:0] bresp,
    input logic       arvalid,
    input logic       arready,
    input logic [5:0] arid,
    input logic [7:0] arlen,
    input logic       rvalid,
    input logic       rready,
    input logic [5:0] rid,
    input logic [1:0] rresp,
    input logic       rlast
);

  // BURST TRACKING
  logic       write_open;
  logic       write_data_done;
  logic [5:0] write_id;
  logic       read_open;
  logic [5:0] read_id;
  logic [8:0] read_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_open      <= 1'b0;
      write_data_done <= 1'b0;
      read_open       <= 1'b0;
      read_left       <= '0;
    end else begin
      if (awvalid && awready) begin
        write_open <= 1'b1;
        write_id   <= awid;
      end
      if (wvalid && wready && wlast) write_data_done <= 1'b1;
      if (bvalid && bready) begin
        write_open      <= 1'b0;
        write_data_done <= 1'b0;
      end
      if (arvalid && arready) begin
        read_open <= 1'b1;
        read_id   <= arid;
        read_left <= {1'b0, arlen} + 9'd1;
      end else if (rvalid && rready) begin
        read_left <= read_left - 9'd1;
        if (rlast) read_open <= 1'b0;
      end
    end
  end

  // CLOSED UNTIL INIT DONE
  a_closed_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      ctl_init_done
  ) |-> !awready && !arready)
  else $error("cl2_io_decerr: ready before initialization finished");

  // HANDSHAKES HELD
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ))
  else $error("cl2_io_decerr: B dropped or changed before BREADY");

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rresp, rlast}
  ))
  else $error("cl2_io_decerr: R dropped or changed before RREADY");

  // RESPONSES
  a_b_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    bvalid |-> write_open && write_data_done && bid == write_id && bresp == 2'b11)
  else $error("cl2_io_decerr: B before the last W beat or with the wrong ID or response");

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) wready |-> write_open && !write_data_done)
  else $error("cl2_io_decerr: W taken outside a burst");

  a_r_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    rvalid |-> read_open && rid == read_id && rresp == 2'b11 && rlast == (read_left == 9'd1))
  else $error("cl2_io_decerr: R beat with the wrong ID, response or RLAST");

endmodule

bind cl2_io_decerr cl2_io_decerr_chk u_cl2_io_decerr_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .ctl_init_done(ctl_init_done),
    .awvalid      (io_axi_awvalid),
    .awready      (io_axi_awready),
    .awid         (io_axi_awid),
    .wvalid       (io_axi_wvalid),
    .wready       (io_axi_wready),
    .wlast        (io_axi_wlast),
    .bvalid       (io_axi_bvalid),
    .bready       (io_axi_bready),
    .bid          (io_axi_bid),
    .bresp        (io_axi_bresp),
    .arvalid      (io_axi_arvalid),
    .arready      (io_axi_arready),
    .arid         (io_axi_arid),
    .arlen        (io_axi_arlen),
    .rvalid       (io_axi_rvalid),
    .rready       (io_axi_rready),
    .rid          (io_axi_rid),
    .rresp        (io_axi_rresp),
    .rlast        (io_axi_rlast)
);
