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
    input logic [          BANKS-1:0] iop_req_valid,
    input logic [       BANKS*64-1:0] iop_req_wstrb,
    input logic [        BANKS*3-1:0] pf_req_core,
    input logic [BANKS*NSRC*NSRC-1:0] bank_src_older,
    input logic [     BANKS*NSRC-1:0] arb_grant,
    input logic [     BANKS*NSRC-1:0] arb_req_valid,
    input logic [     BANKS*NSRC-1:0] bank_src_ok,
    input logic [          BANKS-1:0] bank_req_open,
    input logic [          BANKS-1:0] xbar_req_valid,
    input logic [        BANKS*4-1:0] xbar_req_src,
    input logic [        BANKS*3-1:0] xbar_req_opcode,
    input logic [        BANKS*6-1:0] xbar_req_txn,
    input logic [       BANKS*64-1:0] xbar_req_wstrb,
    input logic [     BANKS*NSRC-1:0] xbar_rsp_free,
    input logic [    BANKS*NCORE-1:0] xbar_wback_free,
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

    a_req_source :
    assert property (@(posedge clk) disable iff (!rst_n) xbar_req_valid[b] |-> src < NSRC)
    else $error("cl2_xbar: bank %0d granted source %0d, which does not exist", b, src);

    // FILL SOURCE
    // The prefetcher gets a slot only when no other source could use it.
    logic [NSRC-2:0] others_q;
    always @(posedge clk)
      others_q <= (arb_req_valid[b*NSRC+:NSRC-1] & bank_src_ok[b*NSRC+:NSRC-1]
                   & ~arb_grant[b*NSRC+:NSRC-1]);

    a_prefetch_idle_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
      ##1 arb_grant[b*NSRC+NSRC-1] |-> others_q == '0)
    else $error("cl2_xbar: bank %0d granted the prefetcher while another source was eligible", b);

    // REQUEST PAYLOAD
    a_core_opcode :
    assert property (@(posedge clk) disable iff (!rst_n)
      xbar_req_valid[b] && src < NCORE |-> !xbar_req_opcode[b*3+2])
    else $error("cl2_xbar: bank %0d core request with a bank-only opcode", b);

    a_write_fields :
    assert property (@(posedge clk) disable iff (!rst_n)
      xbar_req_wstrb[b*64+:64] == ((xbar_req_valid[b] && src == NCORE) ? iop_req_wstrb[b*64+:64] : '0))
    else $error("cl2_xbar: bank %0d write strobes not from the granted I/O head", b);

    a_prefetch_core :
    assert property (@(posedge clk) disable iff (!rst_n)
      xbar_req_valid[b] && src == NCORE + 1 |-> xbar_req_txn[b*6+:6] == {3'b000, pf_req_core[b*3+:3]})
    else $error("cl2_xbar: bank %0d prefetch without its core in the transaction ID", b);

    // RESPONSE DESTINATIONS
    a_rsp_dest :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!bank_rspd_valid[b] || bank_rspd_dest[b*4+:4] <= NCORE)
      && (!bank_rspc_valid[b] || bank_rspc_dest[b*4+:4] <= NCORE))
    else $error("cl2_xbar: bank %0d response to a destination that takes none", b);

    a_no_prefetch_free :
    assert property (@(posedge clk) disable iff (!rst_n) !xbar_rsp_free[b*NSRC+NSRC-1])
    else $error("cl2_xbar: bank %0d response slot freed for the prefetcher", b);

    // SNOOP RESPONSE MESSAGES
    // The ready level still shows the slot free when the first beat reaches
    // the bank, because it drops only in the cycle after.
    logic srsp_open_q;
    always @(posedge clk or negedge rst_n)
      if (!rst_n) srsp_open_q <= 1'b0;
      else if (xbar_srsp_valid[b]) srsp_open_q <= !xbar_srsp_last[b];
      else srsp_open_q <= 1'b0;

    a_srsp_start_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
      xbar_srsp_valid[b] && !srsp_open_q |-> bank_srsp_ready[b*NCORE+srsp_core])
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
    assert property (@(posedge clk) disable iff (!rst_n) xbar_srsp_take[c] |=> $countones(
        xbar_srsp_valid & bank_sel(c)
    ) == 1)
    else $error("cl2_xbar: more than one bank took an SRSP beat of core %0d", c);
  end

  // RESPONSE SLOTS
  // Response messages held in each destination's queue, per bank, counted
  // from the routed responses and the free pulses. The crossbar does not see
  // RSP last flags, so a run of data beats to one destination in consecutive
  // cycles counts as half its length, rounded up. That never counts more
  // messages than were sent. The crossbar does not see opcodes either, so a
  // core's count covers its response slots and its WbAck slots together, and
  // the bank checker keeps them apart. The I/O port gets no WbAck, so a
  // source flagged as having a response slot there must not have both of
  // that bank's slots held, counting a slot freed in the same cycle as free.
  localparam int NDEST = NCORE + 1;
  int rsp_held[BANKS][NDEST];
  logic [BANKS-1:0] run_open_q;  // the last data beat started a counted pair
  logic [BANKS*4-1:0] run_dest_q;
  logic [BANKS-1:0] beat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < BANKS; b++) for (int d = 0; d < NDEST; d++) rsp_held[b][d] <= 0;
      run_open_q <= '0;
      beat_q <= '0;
      run_dest_q <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        logic [3:0] dest;
        logic counted;
        dest = bank_rspd_dest[b*4+:4];
        counted = bank_rspd_valid[b] && !(beat_q[b] && run_open_q[b] && run_dest_q[b*4+:4] == dest);
        beat_q[b] <= bank_rspd_valid[b];
        run_dest_q[b*4+:4] <= dest;
        run_open_q[b] <= counted;
        for (int d = 0; d < NDEST; d++) begin
          int held;
          held = rsp_held[b][d];
          if (counted && dest == d) held++;
          if (bank_rspc_valid[b] && bank_rspc_dest[b*4+:4] == d) held++;
          if (xbar_rsp_free[b*NSRC+d] && held > 0) held--;
          if (d < NCORE && xbar_wback_free[b*NCORE+d] && held > 0) held--;
          rsp_held[b][d] <= held;
        end
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_slots
    for (genvar d = 0; d < NDEST; d++) begin : g_dest
      localparam int LIMIT = (d < NCORE) ? 5 : 2;

      a_rsp_slots_held :
      assert property (@(posedge clk) disable iff (!rst_n) rsp_held[b][d] <= LIMIT)
      else $error("cl2_xbar: bank %0d holds more than %0d slots of %0d", b, LIMIT, d);

      if (d == NCORE) begin : g_io
        a_src_ok_slot :
        assert property (@(posedge clk) disable iff (!rst_n)
          bank_src_ok[b*NSRC+d] |-> rsp_held[b][d] - int'(xbar_rsp_free[b*NSRC+d]) < 2)
        else $error("cl2_xbar: bank %0d flags a response slot for %0d with both held", b, d);
      end
    end
  end

  // AGE ORDER
  // Arrival stamps kept here from the allocation pulses and the I/O heads.
  // Two heads of one bank must be ordered by arrival. A core entry counts
  // as older than an I/O head that comes on view in its allocation cycle,
  // and the lower core is older on a tie between cores.
  longint unsigned stamp[NCORE][3];
  longint unsigned io_stamp_q[BANKS];
  longint unsigned io_stamp[BANKS];
  logic [BANKS-1:0] io_valid_q;
  logic [BANKS-1:0] io_grant_q;
  longint unsigned now;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      io_stamp[b] = io_stamp_q[b];
      if (iop_req_valid[b] && (!io_valid_q[b] || io_grant_q[b]))
        io_stamp[b] = now * (NCORE + 1) + NCORE;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= 0;
      io_valid_q <= '0;
      io_grant_q <= '0;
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
          if (adp_req_valid[s*BANKS+b] && iop_req_valid[b]) begin
            a_io_age_order :
            assert (bank_src_older[b*NSRC*NSRC+s*NSRC+NCORE]
                == (stamp[s][adp_req_head[(s*BANKS+b)*2+:2]] < io_stamp[b])
                && bank_src_older[b*NSRC*NSRC+NCORE*NSRC+s]
                == !bank_src_older[b*NSRC*NSRC+s*NSRC+NCORE])
            else $error("cl2_xbar: bank %0d age order of core %0d and the I/O port is wrong", b, s);
          end
        end
        io_stamp_q[b] <= io_stamp[b];
        io_valid_q[b] <= iop_req_valid[b];
        io_grant_q[b] <= arb_grant[b*NSRC+NCORE];
      end
      for (int c = 0; c < NCORE; c++) begin
        for (int e = 0; e < 3; e++) begin
          if (adp_req_alloc[c*3+e]) stamp[c][e] <= now * (NCORE + 1) + longint'(c);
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
    .iop_req_valid  (iop_req_valid),
    .iop_req_wstrb  (iop_req_wstrb),
    .pf_req_core    (pf_req_core),
    .bank_src_older (bank_src_older),
    .arb_grant      (arb_grant),
    .arb_req_valid  (arb_req_valid),
    .bank_src_ok    (bank_src_ok),
    .bank_req_open  (bank_req_open),
    .xbar_req_valid (xbar_req_valid),
    .xbar_req_src   (xbar_req_src),
    .xbar_req_opcode(xbar_req_opcode),
    .xbar_req_txn   (xbar_req_txn),
    .xbar_req_wstrb (xbar_req_wstrb),
    .xbar_rsp_free  (xbar_rsp_free),
    .xbar_wback_free(xbar_wback_free),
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
    .xbar_srsp_valid(xbar_srsp_valid),
    .xbar_srsp_core (xbar_srsp_core),
    .xbar_srsp_last (xbar_srsp_last),
    .xbar_srsp_take (xbar_srsp_take)
);
