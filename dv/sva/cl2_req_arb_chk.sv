// Assertions for cl2_req_arb.
module cl2_req_arb_chk #(
    parameter int NSRC = 10
) (
    input logic            clk,
    input logic            rst_n,
    input logic [NSRC-1:0] req_valid,
    input logic [NSRC-1:0] src_ok,
    input logic            req_open,
    input logic [NSRC-1:0] grant
);

  // ONE-HOT GRANT
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("cl2_req_arb: grant %b is not one-hot", grant);

  // ELIGIBILITY GATING
  a_grant_open :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (grant != '0) |-> $past(req_open))
  else $error("cl2_req_arb: grant without an open request slot");

  a_grant_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (grant & ~$past(
      req_valid & src_ok
  )) == '0)
  else $error("cl2_req_arb: grant %b to a source that was not valid and eligible", grant);

  // NO BACK-TO-BACK GRANT TO ONE SOURCE
  a_grant_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (grant & $past(grant)) == '0)
  else $error("cl2_req_arb: source granted in consecutive cycles");

endmodule

bind cl2_req_arb cl2_req_arb_chk #(
    .NSRC(NSRC)
) u_req_arb_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(req_valid),
    .src_ok   (src_ok),
    .req_open (req_open),
    .grant    (grant)
);
