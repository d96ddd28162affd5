// Simulation twin of the MSHR read wait at one bank.
module cl2_mshr_wait_chk #(
    parameter int MSHRS      = 32,
    parameter int WAIT_LIMIT = 3,
    parameter int TURN_LIMIT = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             xbar_req_valid,
    input logic             read_p0_kept,     // an MSHR read entered P0 and was not dropped
    input logic [MSHRS-1:0] want_read,        // wants a replay or send and has its slot
    input logic [MSHRS-1:0] read_served
);

  // Counted while the entry keeps its slot. Before it is due WAIT_LIMIT
  // reads pass it, then at most TURN_LIMIT requests ahead of each due
  // entry picked before it and of its own pick.
  localparam int REQ_MAX = WAIT_LIMIT + TURN_LIMIT * MSHRS;
  localparam int READ_MAX = WAIT_LIMIT + (TURN_LIMIT + 1) * MSHRS - 1;

  int req_passed_q[MSHRS];
  int read_passed_q[MSHRS];
  int req_worst_q;
  int read_worst_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < MSHRS; k++) begin
        req_passed_q[k]  <= 0;
        read_passed_q[k] <= 0;
      end
      req_worst_q  <= 0;
      read_worst_q <= 0;
    end else begin
      for (int k = 0; k < MSHRS; k++) begin
        if (!want_read[k] || read_served[k]) begin
          req_passed_q[k]  <= 0;
          read_passed_q[k] <= 0;
        end else if (xbar_req_valid || read_p0_kept) begin
          read_passed_q[k] <= read_passed_q[k] + 1;
          if (read_passed_q[k] + 1 > read_worst_q) read_worst_q <= read_passed_q[k] + 1;
          if (xbar_req_valid) begin
            req_passed_q[k] <= req_passed_q[k] + 1;
            if (req_passed_q[k] + 1 > req_worst_q) req_worst_q <= req_passed_q[k] + 1;
          end
        end
      end
    end
  end

  for (genvar gk = 0; gk < MSHRS; gk++) begin : g_entry
    a_mshr_read_requests :
    assert property (@(posedge clk) disable iff (!rst_n) req_passed_q[gk] <= REQ_MAX);
    a_mshr_read_windows :
    assert property (@(posedge clk) disable iff (!rst_n) read_passed_q[gk] <= READ_MAX);
  end

  final begin
    if ($test$plusargs("hit_wait_report")) begin
      $display("cl2_mshr_wait_chk %m: at most %0d requests and %0d reads passed an MSHR read, bounds %0d and %0d",
               req_worst_q, read_worst_q, REQ_MAX, READ_MAX);
    end
  end

endmodule

bind cl2_bank_arb cl2_mshr_wait_chk #(
    .MSHRS     (CL2_MSHRS),
    .WAIT_LIMIT(WAIT_LIMIT),
    .TURN_LIMIT(TURN_LIMIT)
) u_cl2_mshr_wait_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .xbar_req_valid(xbar_req_valid),
    .read_p0_kept  (read_p0_kept),
    .want_read     (want_read),
    .read_served   (read_served)
);
