// Bank arbiter choosing one pipeline operation per cycle.
module cl2_bank_arb #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512
) (
    clk,
    rst_n,
    init_done,
    bank_req_open,
    bank_src_ok,
    xbar_req_valid,
    xbar_req_src,
    xbar_req_mrg,
    xbar_rsp_free,
    xbar_wback_free,
    mshr_free_ok,
    trk_free_ok,
    mshr_valid,
    mshr_want_replay,
    mshr_want_send,
    mshr_want_install,
    mshr_lbsel,
    pipe_p4_merge_lbb,
    pipe_p4_merge_mshr,
    mshr_mrg,
    mshr_mnt,
    mnt_req_valid,
    fix_valid,
    arb_fix_take,
    wb_want,
    wb_need_ack,
    pipe_p4_release_slot,
    pipe_p4_return_wback,
    pipe_p4_release_dest,
    mshr_src_hot,
    mshr_fwd_resv,
    mshr_fwd_cancel,
    mshr_fwd_dest,
    mshr_fwd_query_dest,
    arb_fwd_ok_vec,
    arb_fwd_own_vec,
    arb_fwd_other_vec,
    pipe_p0_drop,
    arb_next_mshr_v,
    arb_next_mshr,
    arb_next_slot_v,
    arb_next_slot,
    arb_pick_valid,
    arb_pick_replay,
    arb_pick_send,
    arb_pick_install,
    arb_pick_srsp,
    arb_pick_mshr,
    arb_pick_slot,
    arb_pick_mnt,
    arb_pick_fix,
    arb_rsp_avail_flat
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  /* verilator lint_off UNUSEDSIGNAL */  // the bank hash ignores bank bits above the bank count
  `include "cl2_defs.vh"
  `include "cl2_geom.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire init_done;

  // REQUEST WINDOWS AND ELIGIBILITY
  output wire bank_req_open;
  output reg [CL2_NSRC-1:0] bank_src_ok;
  input wire xbar_req_valid;
  input wire [CL2_SRC_W-1:0] xbar_req_src;
  input wire xbar_req_mrg;  // the request may end in the merge path
  input wire [CL2_NSRC-1:0] xbar_rsp_free;
  input wire [CL2_NCORE-1:0] xbar_wback_free;
  input wire mshr_free_ok;
  input wire trk_free_ok;
  input wire [CL2_MSHRS-1:0] mshr_valid;

  // WORK OFFERED
  input wire [CL2_MSHRS-1:0] mshr_want_replay;
  input wire [CL2_MSHRS-1:0] mshr_want_send;
  input wire [CL2_MSHRS-1:0] mshr_want_install;
  input wire [CL2_MSHRS-1:0] mshr_lbsel;
  input wire pipe_p4_merge_lbb;  // a WriteBack merged at P4 moves its MSHR to line buffer B
  input wire [CL2_MSHR_W-1:0] pipe_p4_merge_mshr;
  input wire [CL2_MSHRS-1:0] mshr_mrg;
  input wire [CL2_MSHRS-1:0] mshr_mnt;

  // MAINTENANCE OFFER
  input wire mnt_req_valid;

  // DIRECTORY REPAIR OFFER
  input wire fix_valid;
  output wire arb_fix_take;

  input wire [CL2_NCORE-1:0] wb_want;
  input wire [CL2_NCORE-1:0] wb_need_ack;

  // SLOTS RETURNED AT P4
  input wire pipe_p4_release_slot;  // a parked request
  input wire pipe_p4_return_wback;  // a retried SRSP message or a held WbAck
  input wire [CL2_SRC_W-1:0] pipe_p4_release_dest;
  input wire [CL2_MSHRS*CL2_NSRC-1:0] mshr_src_hot;  // bit d of entry k: k answers source d
  input wire mshr_fwd_resv;
  input wire mshr_fwd_cancel;
  input wire [CL2_SRC_W-1:0] mshr_fwd_dest;
  input wire [CL2_SRC_W-1:0] mshr_fwd_query_dest;
  output reg [CL2_MSHRS-1:0] arb_fwd_ok_vec;  // a forward of entry k finds its slot, P0 holds no request
  output reg [CL2_MSHRS-1:0] arb_fwd_own_vec;  // the same, P0 holds a request of its destination
  output reg [CL2_MSHRS-1:0] arb_fwd_other_vec;  // the same, P0 holds a request of another source
  input wire pipe_p0_drop;

  // PICK FOR THE NEXT CYCLE
  output wire arb_next_mshr_v;
  output wire [CL2_MSHR_W-1:0] arb_next_mshr;
  output wire arb_next_slot_v;
  output wire [CL2_CORE_W-1:0] arb_next_slot;

  // PICK AT P0
  output reg arb_pick_valid;
  output reg arb_pick_replay;
  output reg arb_pick_send;
  output reg arb_pick_install;
  output reg arb_pick_srsp;
  output reg [CL2_MSHR_W-1:0] arb_pick_mshr;
  output reg [CL2_CORE_W-1:0] arb_pick_slot;
  output reg arb_pick_mnt;  // a maintenance operation enters P0, bank_mnt_take
  output reg arb_pick_fix;

  // STATE FOR CHECKERS
  output wire [CL2_NSRC*3-1:0] arb_rsp_avail_flat;

  localparam [2:0] SLOTS = CL2_RSP_SLOTS[2:0];
  localparam [2:0] IO_SLOTS = 3'd2;  // the I/O port keeps two
  localparam [1:0] WBACK_SLOTS = CL2_WBACK_SLOTS[1:0];
  localparam [1:0] TURN_LIMIT = 2'd3;
  localparam [1:0] WAIT_LIMIT = 2'd3;  // reads that pass an MSHR read before it is due
  localparam integer IO_MSHR_LIMIT = 16;  // MSHRs the I/O port may hold before it is held out

  // CYCLE KIND AT P0
  // A read window may follow any cycle whose P0 holds no read operation, so a
  // request on an idle bank never waits for a phase. Reads are still at least
  // two cycles apart, which keeps the data port and the array free for them.
  wire pick_read_p0 = arb_pick_valid && (arb_pick_replay || arb_pick_send || arb_pick_mnt);
  wire nonread_p0 = arb_pick_valid && (arb_pick_install || arb_pick_srsp || arb_pick_fix);

  // A core AMO sends its AmoResult on the data port six cycles after its P4,
  // where the first beat of a read issued two cycles later would be, so no
  // read is issued two or three cycles after it. The cycle after it takes a
  // non-read operation and the next stays empty, because two non-read
  // operations in a row would read the line buffers in the same cycle. I/O
  // writes and merges and maintenance operations only write line buffer B
  // six cycles after P4, which no snooping-hit capture can meet, so they
  // need no gap.
  wire [CL2_NSRC-1:0] drop_src = mshr_src_hot[arb_pick_mshr*CL2_NSRC+:CL2_NSRC];
  wire amo_p0 = (xbar_req_valid && xbar_req_mrg && (xbar_req_src < CL2_SRC_IO)) ||
      (arb_pick_valid && !pipe_p0_drop && (arb_pick_replay || arb_pick_send) &&
      mshr_mrg[arb_pick_mshr] && (drop_src[CL2_NCORE-1:0] != {CL2_NCORE{1'b0}}));
  reg amo_p1_q;
  reg amo_p2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amo_p1_q <= 1'b0;
      amo_p2_q <= 1'b0;
    end else begin
      amo_p1_q <= amo_p0;
      amo_p2_q <= amo_p1_q;
    end
  end

  // ROTATING PICKS
  // One-hot first set bit at or above the pointer, wrapping to the bottom.
  // The prefix OR is built in log steps to keep the pick shallow.
  function [CL2_MSHRS-1:0] first32;
    input [CL2_MSHRS-1:0] vector;
    input [CL2_MSHR_W-1:0] start;
    reg [CL2_MSHRS-1:0] upper;
    reg [CL2_MSHRS-1:0] pool;
    reg [CL2_MSHRS-1:0] below;
    integer step;
    begin
      upper = vector & ({CL2_MSHRS{1'b1}} << start);
      pool  = (upper != {CL2_MSHRS{1'b0}}) ? upper : vector;
      below = pool << 1;
      for (step = 1; step < CL2_MSHRS; step = step * 2) begin
        below = below | (below << step);
      end
      first32 = pool & ~below;
    end
  endfunction

  function [CL2_NCORE-1:0] first8;
    input [CL2_NCORE-1:0] vector;
    input [CL2_CORE_W-1:0] start;
    reg [CL2_NCORE-1:0] upper;
    reg [CL2_NCORE-1:0] pool;
    reg [CL2_NCORE-1:0] below;
    integer step;
    begin
      upper = vector & ({CL2_NCORE{1'b1}} << start);
      pool  = (upper != {CL2_NCORE{1'b0}}) ? upper : vector;
      below = pool << 1;
      for (step = 1; step < CL2_NCORE; step = step * 2) begin
        below = below | (below << step);
      end
      first8 = pool & ~below;
    end
  endfunction

  function [CL2_MSHR_W-1:0] index32;
    input [CL2_MSHRS-1:0] onehot;
    integer k;
    begin
      index32 = {CL2_MSHR_W{1'b0}};
      for (k = 0; k < CL2_MSHRS; k = k + 1) begin
        index32 = index32 | (onehot[k] ? k[CL2_MSHR_W-1:0] : {CL2_MSHR_W{1'b0}});
      end
    end
  endfunction

  function [CL2_CORE_W-1:0] index8;
    input [CL2_NCORE-1:0] onehot;
    integer k;
    begin
      index8 = {CL2_CORE_W{1'b0}};
      for (k = 0; k < CL2_NCORE; k = k + 1) begin
        index8 = index8 | (onehot[k] ? k[CL2_CORE_W-1:0] : {CL2_CORE_W{1'b0}});
      end
    end
  endfunction

  // RESPONSE SLOTS
  // A slot is taken only by an operation that will answer: a new request at
  // P0, an MSHR operation at its pick and a forwarded fill when armed. An
  // operation that parks at P4 gives its slot back. WbAcks use slots of
  // their own, below.
  //
  // The slots taken by this cycle's picks and forwarded fills are held one
  // cycle in pick_taken_q and fwd_taken_q before they leave avail_q, so the
  // pick does not feed the counter adders. The free count is avail_q less
  // both. The picks read free_one_q and free_two_q instead, which register
  // whether that count is at least one or two, which is all the picks and
  // the eligibility need to know.
  reg [2:0] avail_q[0:CL2_NSRC-1];
  reg [CL2_NSRC-1:0] pick_taken_q;
  reg [CL2_NSRC-1:0] fwd_taken_q;
  reg [CL2_NSRC-1:0] free_one_q;
  reg [CL2_NSRC-1:0] free_two_q;
  reg [2:0] avail_free[0:CL2_NSRC-1];
  reg [2:0] avail_back[0:CL2_NSRC-1];
  reg [2:0] avail_less[0:CL2_NSRC-1];
  reg [CL2_NSRC-1:0] req_p0;
  reg [CL2_NSRC-1:0] keep_one;  // a slot stays promised to the next request
  reg [CL2_NSRC-1:0] pick_may;  // the read pick may answer the source
  reg [CL2_NSRC-1:0] slot_ok_idle;
  reg [CL2_NSRC-1:0] fwd_ok;
  reg [CL2_NSRC-1:0] pick_take;
  reg [CL2_NSRC-1:0] fwd_take;
  reg [CL2_NSRC-1:0] query_dest;
  reg [CL2_NSRC-1:0] took_none;
  reg [CL2_NSRC-1:0] took_one;
  reg [CL2_NSRC-1:0] one_next;
  reg [CL2_NSRC-1:0] two_next;
  reg [4:0] back_gt[0:CL2_NSRC-1];  // bit k: avail_back above k
  reg [CL2_MSHRS-1:0] mshr_slot_ok;
  reg [CL2_MSHRS-1:0] src_is[0:CL2_NSRC-1];  // MSHR k answers destination d
  wire r_take;
  wire r_take_early;  // r_take unless a request is at P0
  wire [CL2_MSHRS-1:0] r_take_onehot;
  wire wb_take;
  wire [CL2_CORE_W-1:0] wb_take_core;
  integer d;
  integer k;

  always @(*) begin
    for (d = 0; d < CL2_NSRC; d = d + 1) begin
      for (k = 0; k < CL2_MSHRS; k = k + 1) begin
        src_is[d][k] = mshr_src_hot[k*CL2_NSRC+d];
      end
    end
  end

  // Slots promised by the registered eligibility stay free for the request
  // that may arrive in the next cycle.
  //
  // A read window is only opened when P0 holds no read, so the read pick
  // uses slot_ok_idle, which assumes exactly that and does not wait for the
  // crossbar grant. Where P0 does hold a read the pick is not taken.
  //
  // The forwarded fill is checked three ways, for no request at P0, for a
  // request of the fill's destination and for one of another source. The
  // forward logic picks one with the crossbar grant as the last select, so
  // the grant does not pass through the per-entry answers.
  always @(*) begin
    for (d = 0; d < CL2_NSRC; d = d + 1) begin
      avail_free[d] = avail_q[d] - {2'd0, pick_taken_q[d]} - {2'd0, fwd_taken_q[d]};
      slot_ok_idle[d] = (d[CL2_SRC_W-1:0] == CL2_SRC_PF) ||
          (bank_src_ok[d] ? free_two_q[d] : free_one_q[d]);
      req_p0[d] = xbar_req_valid && (xbar_req_src == d[CL2_SRC_W-1:0]);
      keep_one[d] = !pick_read_p0 && bank_src_ok[d];
    end
    // maintenance operations answer no source
    for (k = 0; k < CL2_MSHRS; k = k + 1) begin
      mshr_slot_ok[k] = mshr_mnt[k];
      for (d = 0; d < CL2_NSRC; d = d + 1) begin
        mshr_slot_ok[k] = mshr_slot_ok[k] | (slot_ok_idle[d] && src_is[d][k]);
      end
    end
  end

  // Slots taken by this cycle's pick, and the check for a forwarded fill
  // against what the pick leaves.
  always @(*) begin
    for (d = 0; d < CL2_NSRC; d = d + 1) begin
      pick_may[d]  = r_take_early && ((r_take_onehot & src_is[d]) != {CL2_MSHRS{1'b0}});
      pick_take[d] = pick_may[d] && !xbar_req_valid;
      if (pick_may[d]) begin
        fwd_ok[d] = !keep_one[d] && free_two_q[d];
      end else begin
        fwd_ok[d] = keep_one[d] ? free_two_q[d] : free_one_q[d];
      end
      query_dest[d] = mshr_fwd_query_dest == d[CL2_SRC_W-1:0];
      fwd_take[d]   = mshr_fwd_resv && query_dest[d];
    end
  end

  // The answers are given per entry, so the R beat's entry only selects
  // them and the slot query does not wait for the entry's destination. A
  // request at P0 holds its own slot and cancels the read pick.
  always @(*) begin
    for (k = 0; k < CL2_MSHRS; k = k + 1) begin
      arb_fwd_ok_vec[k]    = 1'b0;
      arb_fwd_own_vec[k]   = 1'b0;
      arb_fwd_other_vec[k] = 1'b0;
      for (d = 0; d < CL2_NSRC; d = d + 1) begin
        arb_fwd_ok_vec[k]    = arb_fwd_ok_vec[k] | (fwd_ok[d] && src_is[d][k]);
        arb_fwd_own_vec[k]   = arb_fwd_own_vec[k] | (free_two_q[d] && src_is[d][k]);
        arb_fwd_other_vec[k] = arb_fwd_other_vec[k] | (free_one_q[d] && src_is[d][k]);
      end
    end
  end

  // Slots given back this cycle, and the free count for the next cycle
  // compared without an adder behind the pick. The request at P0 comes
  // late from the crossbar, so it only selects between counts and compares
  // made without it.
  always @(*) begin
    for (d = 0; d < CL2_NSRC; d = d + 1) begin
      avail_back[d] = avail_free[d];
      if (pipe_p0_drop && drop_src[d]) begin
        avail_back[d] = avail_back[d] + 3'd1;
      end
      if (mshr_fwd_cancel && (mshr_fwd_dest == d[CL2_SRC_W-1:0])) begin
        avail_back[d] = avail_back[d] + 3'd1;
      end
      if (pipe_p4_release_slot && (pipe_p4_release_dest == d[CL2_SRC_W-1:0])) begin
        avail_back[d] = avail_back[d] + 3'd1;
      end
      if (xbar_rsp_free[d]) begin
        avail_back[d] = avail_back[d] + 3'd1;
      end
      avail_less[d] = avail_back[d] - 3'd1;
      back_gt[d][0] = avail_back[d] > 3'd0;
      back_gt[d][1] = avail_back[d] > 3'd1;
      back_gt[d][2] = avail_back[d] > 3'd2;
      back_gt[d][3] = avail_back[d] > 3'd3;
      back_gt[d][4] = avail_back[d] > 3'd4;
      took_none[d]  = !pick_take[d] && !fwd_take[d];
      took_one[d]   = pick_take[d] != fwd_take[d];
      if (req_p0[d]) begin
        one_next[d] = (took_none[d] && back_gt[d][1]) || (took_one[d] && back_gt[d][2]) ||
            back_gt[d][3];
        two_next[d] = (took_none[d] && back_gt[d][2]) || (took_one[d] && back_gt[d][3]) ||
            back_gt[d][4];
      end else begin
        one_next[d] = (took_none[d] && back_gt[d][0]) || (took_one[d] && back_gt[d][1]) ||
            back_gt[d][2];
        two_next[d] = (took_none[d] && back_gt[d][1]) || (took_one[d] && back_gt[d][2]) ||
            back_gt[d][3];
      end
    end
  end

  // Prefetches are never answered, so their count stays full.
  genvar gs;
  generate
    for (gs = 0; gs < CL2_NSRC; gs = gs + 1) begin : g_slot
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          avail_q[gs]      <= (gs == CL2_SRC_IO) ? IO_SLOTS : SLOTS;
          pick_taken_q[gs] <= 1'b0;
          fwd_taken_q[gs]  <= 1'b0;
          free_one_q[gs]   <= 1'b1;
          free_two_q[gs]   <= 1'b1;
        end else if (gs == CL2_SRC_PF) begin
          avail_q[gs]      <= SLOTS;
          pick_taken_q[gs] <= 1'b0;
          fwd_taken_q[gs]  <= 1'b0;
          free_one_q[gs]   <= 1'b1;
          free_two_q[gs]   <= 1'b1;
        end else begin
          avail_q[gs]      <= req_p0[gs] ? avail_less[gs] : avail_back[gs];
          pick_taken_q[gs] <= pick_take[gs];
          fwd_taken_q[gs]  <= fwd_take[gs];
          free_one_q[gs]   <= one_next[gs];
          free_two_q[gs]   <= two_next[gs];
        end
      end
    end
  endgenerate

  genvar g;
  generate
    for (g = 0; g < CL2_NSRC; g = g + 1) begin : g_avail
      assign arb_rsp_avail_flat[g*3+:3] = avail_free[g];
    end
  endgenerate

  // WBACK SLOTS
  // A WriteBack or Evict takes a WbAck slot of its core at its pick, and so
  // does every SRSP message of a core whose WbAck is held. The slot comes
  // back at P4 when the message is retried or its WbAck is held, and when
  // the adapter drains the WbAck. The count lags the pick by one cycle in
  // wback_taken_q, as for the response slots.
  reg [1:0] wback_avail_q[0:CL2_NCORE-1];
  reg [CL2_NCORE-1:0] wback_taken_q;
  reg [CL2_NCORE-1:0] wback_free_q;
  reg [1:0] wback_back[0:CL2_NCORE-1];
  reg [CL2_NCORE-1:0] wback_take;
  reg [CL2_NCORE-1:0] wback_next;

  always @(*) begin
    for (d = 0; d < CL2_NCORE; d = d + 1) begin
      wback_back[d] = wback_avail_q[d] - {1'b0, wback_taken_q[d]};
      if (pipe_p4_return_wback && (pipe_p4_release_dest == d[CL2_SRC_W-1:0])) begin
        wback_back[d] = wback_back[d] + 2'd1;
      end
      if (xbar_wback_free[d]) begin
        wback_back[d] = wback_back[d] + 2'd1;
      end
      wback_take[d] = wb_take && (wb_take_core == d[CL2_CORE_W-1:0]);
      wback_next[d] = wback_take[d] ? (wback_back[d] > 2'd1) : (wback_back[d] != 2'd0);
    end
  end

  genvar gw;
  generate
    for (gw = 0; gw < CL2_NCORE; gw = gw + 1) begin : g_wback
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wback_avail_q[gw] <= WBACK_SLOTS;
          wback_taken_q[gw] <= 1'b0;
          wback_free_q[gw]  <= 1'b1;
        end else begin
          wback_avail_q[gw] <= wback_back[gw];
          wback_taken_q[gw] <= wback_take[gw];
          wback_free_q[gw]  <= wback_next[gw];
        end
      end
    end
  endgenerate

  // ELIGIBILITY
  // A core needs a response slot and a tracker entry, the I/O port a
  // response slot and fewer than IO_MSHR_LIMIT MSHRs of its own, and a
  // prefetch only its MSHR.
  //
  // A destination whose MSHR wants a replay or send and lacks its slot is
  // held out of new requests until none of its MSHRs wants a read. An
  // eligible destination keeps one slot promised to its next request, so
  // without the hold a stream of requests could keep the entry waiting.
  reg [CL2_NSRC-1:0] src_ok_next;
  reg [CL2_NSRC-1:0] read_hold_q;
  reg [CL2_NSRC-1:0] read_hold_next;
  reg [CL2_NSRC-1:0] read_wanted;  // an MSHR of the destination wants a read
  reg [CL2_NSRC-1:0] read_starved;  // one of them lacks its slot
  wire [CL2_MSHRS-1:0] want_rs = (mshr_want_replay | mshr_want_send) & ~mshr_mnt;

  // The I/O count lags by two cycles and a grant may already be on its
  // way, so the port can hold up to IO_MSHR_LIMIT + 2 entries.
  wire [CL2_MSHRS-1:0] io_held = mshr_valid & src_is[CL2_SRC_IO];
  reg [CL2_MSHR_W:0] io_held_count;
  reg io_full_q;

  always @(*) begin
    io_held_count = {(CL2_MSHR_W + 1) {1'b0}};
    for (k = 0; k < CL2_MSHRS; k = k + 1) begin
      io_held_count = io_held_count + {{CL2_MSHR_W{1'b0}}, io_held[k]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      io_full_q <= 1'b0;
    end else begin
      io_full_q <= io_held_count >= IO_MSHR_LIMIT[CL2_MSHR_W:0];
    end
  end

  always @(*) begin
    for (d = 0; d < CL2_NSRC; d = d + 1) begin
      read_wanted[d]    = (want_rs & src_is[d]) != {CL2_MSHRS{1'b0}};
      read_starved[d]   = (want_rs & ~mshr_slot_ok & src_is[d]) != {CL2_MSHRS{1'b0}};
      read_hold_next[d] = (d[CL2_SRC_W-1:0] != CL2_SRC_PF) && read_wanted[d] &&
          (read_hold_q[d] || read_starved[d]);
      if (d < CL2_NCORE) begin
        src_ok_next[d] = init_done && mshr_free_ok && trk_free_ok && one_next[d] &&
            !read_hold_next[d];
      end else if (d[CL2_SRC_W-1:0] == CL2_SRC_IO) begin
        src_ok_next[d] = init_done && mshr_free_ok && one_next[d] && !read_hold_next[d] &&
            !io_full_q;
      end else begin
        src_ok_next[d] = init_done && mshr_free_ok;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_src_ok <= {CL2_NSRC{1'b0}};
      read_hold_q <= {CL2_NSRC{1'b0}};
    end else begin
      bank_src_ok <= src_ok_next;
      read_hold_q <= read_hold_next;
    end
  end

  // HISTORY OF ISSUED INSTALLS AND LINE BUFFER SENDS
  // An install issued four cycles ago writes the tag array in the next cycle,
  // and a send issued four cycles ago reads its line buffer in the two cycles
  // an install issued next would read.
  reg [2:0] inst_hist_q;
  reg [5:0] send_hist_q;
  reg [5:0] send_sel_q;

  // A maintenance operation may clear a tag at its P4, so it counts as an
  // install here.
  wire p0_install = arb_pick_valid && (arb_pick_install || arb_pick_mnt ||
      (arb_pick_replay && !pipe_p0_drop && mshr_mnt[arb_pick_mshr]));
  wire p0_send = arb_pick_valid && arb_pick_send && !pipe_p0_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inst_hist_q <= 3'd0;
      send_hist_q <= 6'd0;
      send_sel_q  <= 6'd0;
    end else begin
      inst_hist_q <= {inst_hist_q[1:0], p0_install};
      send_hist_q <= {send_hist_q[4:0], p0_send};
      send_sel_q  <= {send_sel_q[4:0], p0_send && mshr_lbsel[arb_pick_mshr]};
    end
  end

  wire tag_blocked = inst_hist_q[2];
  // Sends issued three to seven cycles before the install's P0 use the same
  // line buffer read register while the install needs it.
  wire send_on_a = |(send_hist_q & ~send_sel_q & 6'b111110);
  wire send_on_b = |(send_hist_q & send_sel_q & 6'b111110);

  // MSHR READ AGES
  // An entry counts the requests and the MSHR reads of other entries that
  // enter P0 while it waits with its slot. After WAIT_LIMIT of them it is
  // due, and due entries are picked in rotation ahead of entries not yet
  // due. Being due only orders the MSHR reads. How many windows they get is
  // left to the turn count, so no MSHR read closes a window to requests
  // outside its turn.
  // The age clears when the entry's read enters P0 and is not dropped,
  // because a pick that loses its window to a request has not been served.
  reg [1:0] read_age_q[0:CL2_MSHRS-1];
  reg [CL2_MSHRS-1:0] read_due;
  reg [CL2_MSHRS-1:0] read_served;
  wire [CL2_MSHRS-1:0] want_read = (mshr_want_replay | mshr_want_send) & mshr_slot_ok;
  wire read_due_any = read_due != {CL2_MSHRS{1'b0}};
  wire read_p0_kept = arb_pick_valid && (arb_pick_replay || arb_pick_send) && !pipe_p0_drop;

  always @(*) begin
    for (k = 0; k < CL2_MSHRS; k = k + 1) begin
      read_due[k]    = want_read[k] && (read_age_q[k] == WAIT_LIMIT);
      read_served[k] = read_p0_kept && (arb_pick_mshr == k[CL2_MSHR_W-1:0]);
    end
  end

  // READ WINDOW PICK
  reg [CL2_MSHR_W-1:0] rptr_q;
  reg [CL2_MSHR_W-1:0] wptr_q;
  reg [CL2_CORE_W-1:0] sptr_q;
  reg [1:0] turn_q;
  reg [1:0] wturn_q;
  wire [CL2_MSHRS-1:0] rpick_pool = read_due_any ? read_due : want_read;
  wire [CL2_MSHRS-1:0] rpick_onehot = first32(rpick_pool, rptr_q);
  wire [CL2_MSHR_W-1:0] rpick = index32(rpick_onehot);
  wire rpick_replay = (rpick_onehot & mshr_want_replay) != {CL2_MSHRS{1'b0}};
  wire read_work = want_read != {CL2_MSHRS{1'b0}};
  wire req_turn = !read_work || (turn_q != TURN_LIMIT);

  genvar ga;
  generate
    for (ga = 0; ga < CL2_MSHRS; ga = ga + 1) begin : g_age
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_age_q[ga] <= 2'd0;
        end else if (!(mshr_want_replay[ga] || mshr_want_send[ga]) || read_served[ga]) begin
          read_age_q[ga] <= 2'd0;
        end else if (want_read[ga] && (xbar_req_valid || read_p0_kept) &&
            (read_age_q[ga] != WAIT_LIMIT)) begin
          read_age_q[ga] <= read_age_q[ga] + 2'd1;
        end
      end
    end
  endgenerate


  // NON-READ PICK
  // An install reads the line buffer its MSHR selects at P0, so a WriteBack
  // merged at P4 in this cycle already counts as line buffer B.
  wire [CL2_MSHRS-1:0] merge_onehot = {{(CL2_MSHRS - 1) {1'b0}}, pipe_p4_merge_lbb} <<
      pipe_p4_merge_mshr;
  wire [CL2_MSHRS-1:0] lbsel_p0 = mshr_lbsel | merge_onehot;
  wire [CL2_MSHRS-1:0] inst_ok = mshr_want_install &
      ~(send_on_a ? ~lbsel_p0 : {CL2_MSHRS{1'b0}}) & ~(send_on_b ? lbsel_p0 : {CL2_MSHRS{1'b0}});
  wire [CL2_MSHR_W-1:0] ipick = index32(first32(inst_ok, wptr_q));
  wire install_work = inst_ok != {CL2_MSHRS{1'b0}};
  // The window decision leaves out this cycle's P4 merge, which comes too
  // late for bank_req_open. At worst an install waits one window.
  wire [CL2_MSHRS-1:0] inst_ok_early = mshr_want_install &
      ~(send_on_a ? ~mshr_lbsel : {CL2_MSHRS{1'b0}}) & ~(send_on_b ? mshr_lbsel : {CL2_MSHRS{1'b0}});
  wire install_work_early = inst_ok_early != {CL2_MSHRS{1'b0}};
  wire [CL2_NCORE-1:0] wb_ok = wb_want & (~wb_need_ack | wback_free_q);
  wire [CL2_NCORE-1:0] spick_onehot = first8(wb_ok, sptr_q);
  wire [CL2_CORE_W-1:0] spick = index8(spick_onehot);
  wire srsp_work = wb_ok != {CL2_NCORE{1'b0}};
  wire w_work_idle = install_work_early || srsp_work || fix_valid;

  // The next cycle is a read window unless P0 holds a read, a tag write takes
  // the next cycle, or non-read work waits and did not get this cycle.
  //
  // A window that no source is eligible for and no MSHR wants goes to
  // non-read work even right behind an SRSP message or an install, because
  // with every MSHR busy the installs that free them would otherwise get
  // only every other cycle. Two installs in a row would read the line
  // buffers in the same cycle, so an install never follows an install.
  //
  // The window offered to the crossbar leaves out the request now at P0,
  // because the crossbar already holds that grant and opens no slot behind
  // it. This keeps xbar_req_valid off bank_req_open.
  wire window_idle = !read_work && (bank_src_ok == {CL2_NSRC{1'b0}});
  wire nonread_again = window_idle && arb_pick_valid && (arb_pick_srsp || arb_pick_install);
  // No read enters while the repair queue holds an entry, so the queue
  // cannot overflow. The reads already in flight push at most four more
  // entries, and the repair takes every free non-read cycle meanwhile.
  wire open_ok = init_done && !pick_read_p0 && !amo_p1_q && !amo_p2_q && !tag_blocked &&
      !fix_valid;
  wire read_ok = open_ok && !xbar_req_valid;
  wire open_free = open_ok && !(w_work_idle && (!nonread_p0 || nonread_again));
  wire read_slot_free = open_free && !xbar_req_valid;

  // MAINTENANCE
  // An operation is taken in the maintenance slot, one cycle in every
  // CL2_MAINT_PERIOD, or in an idle read window. A window is idle when no
  // MSHR or non-read work waits and the last window opened to requests went
  // unused. A request or a maintenance operation at P0 ends that, so while
  // requests wait only the slot takes windows from them, and a flush on a
  // quiet bank still leaves every other window to the crossbar.
  //
  // The take is decided from the offer and the free MSHR count of the
  // previous cycle, so no port of the bank reaches bank_req_open or
  // bank_mnt_take in the same cycle. An offer stays on the port until it is
  // taken, and no MSHR is allocated at P0 in a cycle that can take one.
  localparam integer PERIOD_W = $clog2(CL2_MAINT_PERIOD);
  reg [PERIOD_W-1:0] period_q;
  reg due_q;
  reg open_q;
  reg req_idle_q;  // the last request window went unused
  reg mnt_seen_q;  // offered last cycle and not taken then
  reg mnt_room_q;  // a free MSHR at the start of the cycle
  wire idle_window = !read_work && !w_work_idle && req_idle_q;
  wire mnt_open = open_ok && mnt_seen_q && mnt_room_q && (due_q || idle_window);
  wire mnt_take = mnt_open && !xbar_req_valid;
  wire read_slot = read_slot_free && !mnt_take;
  wire open_slot = open_free && !mnt_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_q   <= {PERIOD_W{1'b0}};
      due_q      <= 1'b0;
      open_q     <= 1'b0;
      req_idle_q <= 1'b0;
      mnt_seen_q <= 1'b0;
      mnt_room_q <= 1'b0;
    end else begin
      mnt_seen_q <= mnt_req_valid && !(arb_pick_valid && arb_pick_mnt);
      mnt_room_q <= mshr_free_ok;
      open_q     <= bank_req_open;
      if (mnt_take || xbar_req_valid) begin
        req_idle_q <= 1'b0;
      end else if (open_q) begin
        req_idle_q <= 1'b1;
      end
      period_q <= period_q + 1'b1;
      if (mnt_take || !mnt_req_valid) begin
        due_q <= 1'b0;
      end else if (period_q == {PERIOD_W{1'b1}}) begin
        due_q <= 1'b1;
      end
    end
  end

  assign bank_req_open = open_slot && req_turn;
  assign r_take_early  = open_free && !mnt_open && read_work;
  assign r_take        = r_take_early && !xbar_req_valid;
  assign r_take_onehot = rpick_onehot;

  wire w_slot = init_done && !read_slot && !tag_blocked && !amo_p1_q && !mnt_take;
  // A directory repair goes first, because requests on its line replay
  // until it is done.
  wire again_slot = nonread_p0 && read_ok;  // non-read work right behind non-read work
  wire f_take = w_slot && fix_valid && !again_slot;
  wire force_install = install_work && (wturn_q == TURN_LIMIT);
  wire install_after = again_slot && arb_pick_install;
  wire i_take = w_slot && !f_take && install_work && !install_after &&
      (!srsp_work || force_install);
  wire s_take = w_slot && !f_take && srsp_work && !i_take;

  assign arb_fix_take    = f_take;

  assign wb_take         = s_take && ((spick_onehot & wb_need_ack) != {CL2_NCORE{1'b0}});
  assign wb_take_core    = spick;

  assign arb_next_mshr_v = r_take || i_take;
  assign arb_next_mshr   = r_take ? rpick : ipick;
  assign arb_next_slot_v = s_take;
  assign arb_next_slot   = spick;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_pick_valid   <= 1'b0;
      arb_pick_replay  <= 1'b0;
      arb_pick_send    <= 1'b0;
      arb_pick_install <= 1'b0;
      arb_pick_srsp    <= 1'b0;
      arb_pick_mnt     <= 1'b0;
      arb_pick_fix     <= 1'b0;
      rptr_q           <= {CL2_MSHR_W{1'b0}};
      wptr_q           <= {CL2_MSHR_W{1'b0}};
      sptr_q           <= {CL2_CORE_W{1'b0}};
      turn_q           <= 2'd0;
      wturn_q          <= 2'd0;
    end else begin
      arb_pick_valid   <= r_take || i_take || s_take || mnt_take || f_take;
      arb_pick_mnt     <= mnt_take;
      arb_pick_fix     <= f_take;
      arb_pick_replay  <= r_take && rpick_replay;
      arb_pick_send    <= r_take && !rpick_replay;
      arb_pick_install <= i_take;
      arb_pick_srsp    <= s_take;
      // The read pointer moves only for a read that was kept. A pick that a
      // request drops would otherwise move the rotation past its entry.
      if (read_p0_kept) begin
        rptr_q <= arb_pick_mshr + 1'b1;
      end
      if (i_take) begin
        wptr_q <= ipick + 1'b1;
      end
      if (s_take) begin
        sptr_q <= spick + 1'b1;
      end
      // three of four read windows to new requests while MSHR work waits
      if (p0_send || (arb_pick_valid && arb_pick_replay && !pipe_p0_drop)) begin
        turn_q <= 2'd0;
      end else if (xbar_req_valid && (turn_q != TURN_LIMIT)) begin
        turn_q <= turn_q + 2'd1;
      end
      // one of four non-read windows to installs while SRSP messages wait
      if (i_take) begin
        wturn_q <= 2'd0;
      end else if (s_take && install_work && (wturn_q != TURN_LIMIT)) begin
        wturn_q <= wturn_q + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    arb_pick_mshr <= arb_next_mshr;
    arb_pick_slot <= arb_next_slot;
  end

endmodule
