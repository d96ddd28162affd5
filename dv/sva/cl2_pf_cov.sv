// Functional coverage of the prefetcher: reset while it trains or requests.
module cl2_pf_cov #(
    parameter integer BANKS = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic [       23:0] trn_queue_count,
    input logic [       15:0] gen_jobs,
    input logic [BANKS*2-1:0] iss_count,
    input logic [  BANKS-1:0] pf_req_valid
);

  // RESET IN MID-TRAFFIC
  // Demand misses queued for training, a stream job open, or lines queued
  // or offered to a bank, in the last cycle before reset
  logic rst_q;
  logic [2:0] busy_q;

  covergroup cg_pf_reset with function sample (logic [2:0] busy);
    cp_training: coverpoint busy[0] {bins busy = {1};}
    cp_jobs: coverpoint busy[1] {bins busy = {1};}
    cp_requests: coverpoint busy[2] {bins busy = {1};}
  endgroup

  cg_pf_reset u_reset = new();

  initial rst_q = 1'b0;

  always @(posedge clk) begin
    rst_q  <= rst_n;
    busy_q <= rst_n ? {|iss_count || |pf_req_valid, |gen_jobs, |trn_queue_count} : 3'd0;
    if (rst_q && !rst_n) u_reset.sample(busy_q);
  end

endmodule

bind cl2_prefetch cl2_pf_cov #(
    .BANKS(BANKS)
) u_cl2_pf_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .trn_queue_count(trn_queue_count),
    .gen_jobs       (gen_jobs),
    .iss_count      (iss_count),
    .pf_req_valid   (pf_req_valid)
);
