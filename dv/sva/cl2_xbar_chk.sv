// Assertions for cl2_xbar.
module cl2_xbar_chk #(
    parameter int BANKS = 4,
    parameter int NCORE = 8,
    parameter int NSRC  = 10
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [    NCORE*BANKS-1:0] adp_req_valid,
    input logic [  NCORE*BANKS*2-1:0] adp_req_head,
    input logic [        NCORE*3-1:0] adp_req_alloc,
    input logic [BANKS*NSRC*NSRC-1:0] bank_src_older,
    input logic [     BANKS*NSRC-1:0] arb_grant,
    input logic [     BANKS*NSRC-1:0] arb_req_valid,
    input logic [     BANKS*NSRC-1:0] bank_src_ok,
    input logic [          BANKS-1:0] bank_req_open,
    input logic [          BANKS-1:0] xbar_req_valid,
    input logic [        BANKS*4-1:0] xbar_req_src,
    input logic [          BANKS-1:0] bank_rspd_valid,
    input logic [        BANKS*4-1:0] bank_rspd_dest,
    input logic [          BANKS-1:0] bank_rspc_valid,
    input logic [        BANKS*4-1:0] bank_rspc_dest,
    input logic [    NCORE*BANKS-1:0] xbar_snp_valid,
    input logic [    NCORE*BANKS-1:0] adp_snp_ready,
    input logic [          NCORE-1:0] adp_srsp_valid,
    input logic [        NCORE*2-1:0] adp_srsp_bank,
    input logic [          NCORE-1:0] adp_ack_valid,
    input logic [        NCORE*7-1:0] adp_ack_ctag,
    input logic [    BANKS*NCORE-1:0] bank_srsp_ready,
    input logic [          BANKS-1:0] srsp_busy,
    input logic [          BANKS-1:0] xbar_srsp_valid,
    input logic [        BANKS*3-1:0] xbar_srsp_core,
    input logic [          BANKS-1:0] xbar_srsp_last,
    input logic [          NCORE-1:0] xbar_srsp_take
);

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    wire [3:0] src = xbar_req_src[b*4+:4];
    wire [2:0] srsp_core = xbar_srsp_core[b*3+:3];

    // REQUEST GRANT
    a_grant_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(arb_grant[b*NSRC+:NSRC]))
    else $error("cl2_xbar: bank %0d grant not one-hot", b);

    a_req_after_open :
    assert property (@(posedge clk) disable iff (!rst_n) ##1 xbar_req_valid[b] |-> $past(
        bank_req_open[b]
    ))
    else $error("cl2_xbar: bank %0d request without an open slot the cycle before", b);

    logic [NSRC-1:0] eligible_q;
    always @(posedge clk) eligible_q <= arb_req_valid[b*NSRC+:NSRC] & bank_src_ok[b*NSRC+:NSRC];

    a_req_eligible :
    assert property (@(posedge clk) disable iff (!rst_n) ##1 xbar_req_valid[b] |-> eligible_q[src])
    else $error("cl2_xbar: bank %0d granted source %0d that was not eligible", b, src);

    a_req_core_source :
    assert property (@(posedge clk) disable iff (!rst_n) xbar_req_valid[b] |-> src < NCORE)
    else $error("cl2_xbar: bank %0d granted a source that is not built", b);

    // RESPONSE DESTINATIONS
    a_rsp_dest_core :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!bank_rspd_valid[b] || bank_rspd_dest[b*4+:4] < NCORE)
      && (!bank_rspc_valid[b] || bank_rspc_dest[b*4+:4] < NCORE))
    else $error("cl2_xbar: bank %0d response to a destination that is not built", b);

    // SNOOP RESPONSE MESSAGES
    a_srsp_start_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
      xbar_srsp_valid[b] && !srsp_busy[b] |-> bank_srsp_ready[b*NCORE+srsp_core])
    else
      $error("cl2_xbar: bank %0d SRSP started while the slot of core %0d was busy", b, srsp_core);

    logic [2:0] srsp_core_q;
    always @(posedge clk) srsp_core_q <= srsp_core;

    a_srsp_beats_consecutive :
    assert property (@(posedge clk) disable iff (!rst_n)
      xbar_srsp_valid[b] && !xbar_srsp_last[b] |=> xbar_srsp_valid[b] && xbar_srsp_last[b]
        && srsp_core == srsp_core_q)
    else $error("cl2_xbar: bank %0d SRSP data beats not consecutive", b);
  end

  for (genvar c = 0; c < NCORE; c++) begin : g_core
    // SNOOP DELIVERY
    a_snp_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
      (xbar_snp_valid[c*BANKS+:BANKS] & ~adp_snp_ready[c*BANKS+:BANKS]) == '0)
    else $error("cl2_xbar: snoop delivered to a full slot of core %0d", c);

    // BANK FIELDS IN RANGE
    a_srsp_bank_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      adp_srsp_valid[c] |-> adp_srsp_bank[c*2+:2] < BANKS)
    else $error("cl2_xbar: SRSP of core %0d names a bank that is not built", c);

    a_ack_bank_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      adp_ack_valid[c] |-> adp_ack_ctag[c*7+5+:2] < BANKS)
    else $error("cl2_xbar: CompAck of core %0d names a bank that is not built", c);

    // One bank at a time drains a core's SRSP FIFO, which keeps the order of
    // messages per core and bank.
    a_srsp_one_bank :
    assert property (@(posedge clk) disable iff (!rst_n) xbar_srsp_take[c] |-> $countones(
        xbar_srsp_valid & bank_sel(c)
    ) == 1)
    else $error("cl2_xbar: more than one bank took an SRSP beat of core %0d", c);
  end

  // AGE ORDER
  // Arrival stamps kept here from the allocation pulses. Two heads of one
  // bank must be ordered by arrival, the lower core first on a tie.
  longint unsigned stamp[NCORE][3];
  longint unsigned now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= 0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        for (int s = 0; s < NCORE; s++) begin
          for (int t = s + 1; t < NCORE; t++) begin
            if (adp_req_valid[s*BANKS+b] && adp_req_valid[t*BANKS+b]) begin
              a_age_order :
              assert (bank_src_older[b*NSRC*NSRC+s*NSRC+t]
                  == (stamp[s][adp_req_head[(s*BANKS+b)*2+:2]]
                      < stamp[t][adp_req_head[(t*BANKS+b)*2+:2]]))
              else $error("cl2_xbar: bank %0d age order of cores %0d and %0d is wrong", b, s, t);
            end
          end
        end
      end
      for (int c = 0; c < NCORE; c++) begin
        for (int e = 0; e < 3; e++) begin
          if (adp_req_alloc[c*3+e]) stamp[c][e] <= now * NCORE + longint'(c);
        end
      end
      now <= now + 1;
    end
  end

  function automatic logic [BANKS-1:0] bank_sel(input int core);
    for (int b = 0; b < BANKS; b++) bank_sel[b] = xbar_srsp_core[b*3+:3] == core[2:0];
  endfunction

endmodule

bind cl2_xbar cl2_xbar_chk #(
    .BANKS(BANKS)
) u_xbar_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .adp_req_valid  (adp_req_valid),
    .adp_req_head   (adp_req_head),
    .adp_req_alloc  (adp_req_alloc),
    .bank_src_older (bank_src_older),
    .arb_grant      (arb_grant),
    .arb_req_valid  (arb_req_valid),
    .bank_src_ok    (bank_src_ok),
    .bank_req_open  (bank_req_open),
    .xbar_req_valid (xbar_req_valid),
    .xbar_req_src   (xbar_req_src),
    .bank_rspd_valid(bank_rspd_valid),
    .bank_rspd_dest (bank_rspd_dest),
    .bank_rspc_valid(bank_rspc_valid),
    .bank_rspc_dest (bank_rspc_dest),
    .xbar_snp_valid (xbar_snp_valid),
    .adp_snp_ready  (adp_snp_ready),
    .adp_srsp_valid (adp_srsp_valid),
    .adp_srsp_bank  (adp_srsp_bank),
    .adp_ack_valid  (adp_ack_valid),
    .adp_ack_ctag   (adp_ack_ctag),
    .bank_srsp_ready(bank_srsp_ready),
    .srsp_busy      (srsp_busy),
    .xbar_srsp_valid(xbar_srsp_valid),
    .xbar_srsp_core (xbar_srsp_core),
    .xbar_srsp_last (xbar_srsp_last),
    .xbar_srsp_take (xbar_srsp_take)
);
