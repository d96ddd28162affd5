// Bound checker for the completion tracker free count.
module cl2_ctrack_chk #(
    parameter int TRACKERS = 32
) (
    input logic                clk,
    input logic                rst_n,
    input logic                pipe_p0_alloc_trk,
    input logic [         4:0] pipe_p0_alloc_trk_idx,
    input logic [TRACKERS-1:0] resv_q,
    input logic [         5:0] free_cnt_q,
    input logic [         5:0] release_cnt_q
);

  // FREE COUNT
  // The count lags the entry state by the releases held in release_cnt_q.
  logic [5:0] reserved;

  assign reserved = 6'($countones(resv_q));

  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_cnt_q + release_cnt_q == 6'(TRACKERS) - reserved);

  // An entry is reserved only while free, which keeps the free check exact.
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_p0_alloc_trk |-> !resv_q[pipe_p0_alloc_trk_idx]);

endmodule

bind cl2_ctrack cl2_ctrack_chk #(
    .TRACKERS(CL2_TRACKERS)
) u_cl2_ctrack_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pipe_p0_alloc_trk    (pipe_p0_alloc_trk),
    .pipe_p0_alloc_trk_idx(pipe_p0_alloc_trk_idx),
    .resv_q               (resv_q),
    .free_cnt_q           (free_cnt_q),
    .release_cnt_q        (release_cnt_q)
);
