// Functional coverage of the patrol scrubber: reset while a scrub is due.
module cl2_scrub_cov (
    input logic clk,
    input logic rst_n,
    input logic want
);

  // RESET IN MID-TRAFFIC
  // A scrub due, waiting for the port or offered to the bank, in the last
  // cycle before reset
  logic rst_q;
  logic busy_q;

  covergroup cg_scrub_reset with function sample (logic busy);
    cp_due: coverpoint busy {bins busy = {1};}
  endgroup

  cg_scrub_reset u_reset = new();

  initial rst_q = 1'b0;

  always @(posedge clk) begin
    rst_q  <= rst_n;
    busy_q <= rst_n && want;
    if (rst_q && !rst_n) u_reset.sample(busy_q);
  end

endmodule

bind cl2_scrub cl2_scrub_cov u_cl2_scrub_cov (
    .clk  (clk),
    .rst_n(rst_n),
    .want (want)
);
