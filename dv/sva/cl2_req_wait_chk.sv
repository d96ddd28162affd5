// Simulation twin of the request-wait properties proved on the bank arbiter.
module cl2_req_wait_chk #(
    parameter int NSRC    = 10,
    parameter int FILL    = 1,
    parameter int GAP_MAX = 34
) (
    input logic            clk,
    input logic            rst_n,
    input logic [NSRC-1:0] req_valid,
    input logic [NSRC-1:0] src_ok,
    input logic            req_open,
    input logic [NSRC-1:0] grant
);

  localparam int NROT = NSRC - FILL;
  localparam int PASS_MAX = 2 * (NROT - 1);
  localparam int WAIT_MAX = (PASS_MAX + 1) * (GAP_MAX + 1);

  // HEADS FOLLOWED
  // A head is followed from the cycle it comes into view, eligible, until
  // its grant reaches P0. It is dropped if its source is not eligible or
  // its head leaves view first.
  logic [NSRC-1:0] valid_q;
  logic [NSRC-1:0] grant_q;
  logic [NROT-1:0] follow_q;
  int age_q[NROT];
  int passes_q[NROT];
  int opens_q[NROT];  // request slots since the head came into view
  int gap_q;  // closed run in progress while some source is eligible

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= '0;
      grant_q  <= '0;
      follow_q <= '0;
      gap_q    <= 0;
    end else begin
      valid_q <= req_valid;
      grant_q <= grant;
      gap_q   <= (req_open || (src_ok == '0)) ? 0 : gap_q + 1;
      for (int s = 0; s < NROT; s++) begin
        if (follow_q[s]) begin
          age_q[s] <= age_q[s] + 1;
          if (req_open) opens_q[s] <= opens_q[s] + 1;
          if ((grant & ~(NSRC'(1) << s)) != '0) passes_q[s] <= passes_q[s] + 1;
          if (grant[s] || !src_ok[s] || !req_valid[s]) follow_q[s] <= 1'b0;
        end else if (req_valid[s] && (!valid_q[s] || grant_q[s]) && src_ok[s]) begin
          follow_q[s] <= 1'b1;
          age_q[s]    <= 1;
          passes_q[s] <= 0;
          opens_q[s]  <= int'(req_open);
        end
      end
    end
  end

  // WAIT BOUNDS
  // A followed head sees at most two grants to each other source, and
  // reaches P0 within one request slot per grant it sees plus its own.
  for (genvar gs = 0; gs < NROT; gs++) begin : g_src
    a_wait_passed :
    assert property (@(posedge clk) disable iff (!rst_n) follow_q[gs] |-> (passes_q[gs] <= PASS_MAX));
    a_wait_grant :
    assert property (@(posedge clk) disable iff (!rst_n) follow_q[gs] |-> (age_q[gs] <= WAIT_MAX));
    // helper invariants of the proof
    a_wait_slots :
    assert property (@(posedge clk) disable iff (!rst_n) follow_q[gs] |-> (opens_q[gs] <= PASS_MAX + 1));
    a_wait_age_split :
    assert property (@(posedge clk) disable iff (!rst_n)
        follow_q[gs] |-> (age_q[gs] <= opens_q[gs] * (GAP_MAX + 1) + gap_q));
  end

endmodule

bind cl2_req_arb cl2_req_wait_chk #(
    .NSRC(NSRC),
    .FILL(FILL)
) u_cl2_req_wait_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(req_valid),
    .src_ok   (src_ok),
    .req_open (req_open),
    .grant    (grant)
);
