// Bound checker for the prefetcher: request heads, throttling and internal queues.
module cl2_prefetch_chk #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512
) (
    input logic                clk,
    input logic                rst_n,
    input logic                ctl_init_done,
    input logic [         7:0] ctl_pf_enable,
    input logic [         5:0] ctl_pf_threshold,
    input logic [ BANKS*6-1:0] bank_mshr_used,
    input logic [   BANKS-1:0] bank_miss_valid,
    input logic [   BANKS-1:0] pf_req_valid,
    input logic [ BANKS*3-1:0] pf_req_opcode,
    input logic [BANKS*44-1:0] pf_req_addr,
    input logic [ BANKS*3-1:0] pf_req_core,
    input logic [   BANKS-1:0] xbar_pf_grant,
    input logic [   BANKS-1:0] iss_queued,
    input logic [ BANKS*2-1:0] iss_count,
    input logic [ BANKS*8-1:0] iss_take,
    input logic [ BANKS*8-1:0] gen_valid_bank,
    input logic [         7:0] gen_valid,
    input logic [         7:0] gen_take,
    input logic [        15:0] gen_jobs,
    input logic [        23:0] trn_queue_count
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cl2_defs.vh"
  `include "cl2_geom.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int NCORE = 8;
  localparam int QUEUE = 2;
  localparam int INQ = 4;

  // NOTHING OFFERED IN RESET OR BEFORE INIT
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> pf_req_valid == '0)
  else $error("cl2_prefetch: request offered in reset");

  a_init_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !ctl_init_done |-> pf_req_valid == '0)
  else $error("cl2_prefetch: request offered before init done");

  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {bank_miss_valid, xbar_pf_grant, ctl_init_done, ctl_pf_enable}
  ))
  else $error("cl2_prefetch: control input unknown");

  genvar gb;
  genvar gc;
  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_bank
      wire [43:0] addr = pf_req_addr[gb*44+:44];
      wire [ 2:0] core = pf_req_core[gb*3+:3];
      wire [ 7:0] take = iss_take[gb*8+:8];
      wire [ 7:0] offered = gen_valid_bank[gb*8+:8];

      // THROTTLE
      // The head is offered exactly when it is queued and the MSHR count of
      // the cycle before was below the threshold.
      a_below_threshold :
      assert property (@(posedge clk) disable iff (!rst_n) ##1 pf_req_valid[gb] |-> $past(
          bank_mshr_used[gb*6+:6] < ctl_pf_threshold
      ))
      else $error("cl2_prefetch: bank %0d offered after an MSHR count at the threshold", gb);

      a_offered_when_room :
      assert property (@(posedge clk) disable iff (!rst_n)
        ##1 iss_queued[gb] && ctl_init_done && $past(
          bank_mshr_used[gb*6+:6] < ctl_pf_threshold
      ) |-> pf_req_valid[gb])
      else $error("cl2_prefetch: bank %0d held back a head under the threshold", gb);

      // HEAD FIELDS
      a_opcode :
      assert property (@(posedge clk) disable iff (!rst_n)
        pf_req_valid[gb] |-> pf_req_opcode[gb*3+:3] == CL2_BOP_PREFETCH)
      else $error("cl2_prefetch: bank %0d head opcode is not PREFETCH", gb);

      a_line_aligned :
      assert property (@(posedge clk) disable iff (!rst_n) pf_req_valid[gb] |-> addr[5:0] == '0)
      else $error("cl2_prefetch: bank %0d address %h not line aligned", gb, addr);

      a_own_bank :
      assert property (@(posedge clk) disable iff (!rst_n) pf_req_valid[gb] |-> cl2_bank_of(
          addr[43:6]
      ) == gb[CL2_BANK_ID_W-1:0])
      else $error("cl2_prefetch: bank %0d offered line %h of another bank", gb, addr[43:6]);

      a_valid_has_head :
      assert property (@(posedge clk) disable iff (!rst_n) pf_req_valid[gb] |-> iss_queued[gb])
      else $error("cl2_prefetch: bank %0d offered with an empty queue", gb);

      // GRANT HANDSHAKE
      a_grant_offered :
      assert property (@(posedge clk) disable iff (!rst_n) ##1 xbar_pf_grant[gb] |-> $past(
          pf_req_valid[gb]
      ))
      else $error("cl2_prefetch: bank %0d granted without an offered head", gb);

      a_head_held :
      assert property (@(posedge clk) disable iff (!rst_n)
        iss_queued[gb] && !xbar_pf_grant[gb] |=> iss_queued[gb] && $stable(
          pf_req_addr[gb*44+:44]
      ) && $stable(
          pf_req_core[gb*3+:3]
      ))
      else $error("cl2_prefetch: bank %0d head changed before its grant", gb);

      a_queue_depth :
      assert property (@(posedge clk) disable iff (!rst_n) iss_count[gb*2+:2] <= QUEUE)
      else $error("cl2_prefetch: bank %0d queue count above %0d", gb, QUEUE);

      // CORE PICK
      a_take_onehot :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(take))
      else $error("cl2_prefetch: bank %0d took %b", gb, take);

      a_take_offered :
      assert property (@(posedge clk) disable iff (!rst_n) (take & ~offered) == '0)
      else $error("cl2_prefetch: bank %0d took a line not offered to it", gb);

      // A bank takes an offered line while its queue has room for it and
      // for the line taken the cycle before.
      logic took_q;
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) took_q <= 1'b0;
        else took_q <= take != '0;
      end
      wire room = ({1'b0, iss_count[gb*2+:2]} + {2'b00, took_q}) < 3'(QUEUE);

      a_take_when_offered :
      assert property (@(posedge clk) disable iff (!rst_n) offered != '0 && room |-> take != '0)
      else $error("cl2_prefetch: bank %0d left its offered lines with room in its queue", gb);

      logic [4:0] stalled;
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) stalled <= '0;
        else if (offered != '0 && !room && take == '0) stalled <= stalled + 1'b1;
        else stalled <= '0;
      end

      a_stall_bounded :
      assert property (@(posedge clk) disable iff (!rst_n) stalled <= 5'(CL2_PF_STALL))
      else $error("cl2_prefetch: bank %0d held its offered lines past the stall limit", gb);
    end

    for (gc = 0; gc < NCORE; gc = gc + 1) begin : g_core
      // ROUND-ROBIN WAIT
      // A core's line waits at most for the seven other cores at its bank,
      // each pick after at most one stall of a full bank queue.
      logic [7:0] waited;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) waited <= '0;
        else if (gen_valid[gc] && !gen_take[gc]) waited <= waited + 1'b1;
        else waited <= '0;
      end

      a_pick_fair :
      assert property (@(posedge clk) disable iff (!rst_n) waited < 8'(NCORE * (CL2_PF_STALL + 1)))
      else $error("cl2_prefetch: core %0d line waited %0d cycles for its bank", gc, waited);

      // GENERATOR AND TRAINING QUEUE
      a_take_valid :
      assert property (@(posedge clk) disable iff (!rst_n) gen_take[gc] |-> gen_valid[gc])
      else $error("cl2_prefetch: core %0d line taken while none offered", gc);

      a_jobs_packed :
      assert property (@(posedge clk) disable iff (!rst_n) gen_jobs[gc*2+1] |-> gen_jobs[gc*2])
      else $error("cl2_prefetch: core %0d second job without a head job", gc);

      a_miss_queue_depth :
      assert property (@(posedge clk) disable iff (!rst_n) trn_queue_count[gc*3+:3] <= INQ)
      else $error("cl2_prefetch: core %0d miss queue above %0d", gc, INQ);

      a_off_idle :
      assert property (@(posedge clk) disable iff (!rst_n)
        !(ctl_init_done && ctl_pf_enable[gc]) |=> !gen_valid[gc] && trn_queue_count[gc*3+:3] == '0)
      else $error("cl2_prefetch: core %0d still active while disabled", gc);
    end
  endgenerate

endmodule

bind cl2_prefetch cl2_prefetch_chk #(
    .BANKS(BANKS),
    .SETS (SETS)
) u_cl2_prefetch_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctl_init_done   (ctl_init_done),
    .ctl_pf_enable   (ctl_pf_enable),
    .ctl_pf_threshold(ctl_pf_threshold),
    .bank_mshr_used  (bank_mshr_used),
    .bank_miss_valid (bank_miss_valid),
    .pf_req_valid    (pf_req_valid),
    .pf_req_opcode   (pf_req_opcode),
    .pf_req_addr     (pf_req_addr),
    .pf_req_core     (pf_req_core),
    .xbar_pf_grant   (xbar_pf_grant),
    .iss_queued      (iss_queued),
    .iss_count       (iss_count),
    .iss_take        (iss_take),
    .gen_valid_bank  (gen_valid_bank),
    .gen_valid       (gen_valid),
    .gen_take        (gen_take),
    .gen_jobs        (gen_jobs),
    .trn_queue_count (trn_queue_count)
);
