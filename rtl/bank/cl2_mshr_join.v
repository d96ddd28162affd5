// Joined ReadShared requesters of the MSHR file, at most one per core and entry.
module cl2_mshr_join #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512,
    parameter integer MSHRS = 32
) (
    clk,
    rst_n,
    valid_vec,
    miss_vec,
    pin_vec,
    first_vec,
    first_next,
    installed_vec,
    inpipe_vec,
    fill_err_vec,
    vsrc_vec,
    from_core_vec,
    opcode_flat,
    src_flat,
    src_hot_flat,
    txn_flat,
    trk_flat,
    crit_vec,
    fwd_armed,
    fwd_mshr,
    pipe_p4_mshr_v,
    pipe_p4_mshr,
    pipe_p4_sent,
    pipe_p4_core,
    pipe_p4_join,
    pipe_p4_join_mshr,
    arb_pick_mshr,
    joiners_left,
    join_last_send,
    cur_src_flat,
    cur_src_hot,
    rd_crit,
    rd_txn,
    rd_tracker,
    mshr_join_ok
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  /* verilator lint_off UNUSEDSIGNAL */  // the bank hash ignores bank bits above the bank count
  `include "cl2_defs.vh"
  `include "cl2_geom.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer JOINS = MSHRS * CL2_NCORE;

  // PORTS
  input wire clk;
  input wire rst_n;

  // ENTRY STATE
  input wire [MSHRS-1:0] valid_vec;
  input wire [MSHRS-1:0] miss_vec;
  input wire [MSHRS-1:0] pin_vec;
  input wire [MSHRS-1:0] first_vec;  // the first grant has gone
  input wire [MSHRS-1:0] first_next;
  input wire [MSHRS-1:0] installed_vec;
  input wire [MSHRS-1:0] inpipe_vec;
  input wire [MSHRS-1:0] fill_err_vec;
  input wire [MSHRS-1:0] vsrc_vec;
  input wire [MSHRS-1:0] from_core_vec;
  input wire [MSHRS*CL2_REQ_OP_W-1:0] opcode_flat;
  input wire [MSHRS*CL2_SRC_W-1:0] src_flat;
  input wire [MSHRS*CL2_NSRC-1:0] src_hot_flat;
  input wire [MSHRS*CL2_TXN_W-1:0] txn_flat;
  input wire [MSHRS*CL2_TRACKER_W-1:0] trk_flat;
  input wire [MSHRS-1:0] crit_vec;
  input wire fwd_armed;
  input wire [CL2_MSHR_W-1:0] fwd_mshr;

  // P4 OUTCOME
  input wire pipe_p4_mshr_v;
  input wire [CL2_MSHR_W-1:0] pipe_p4_mshr;
  input wire pipe_p4_sent;
  input wire [CL2_CORE_W-1:0] pipe_p4_core;
  input wire pipe_p4_join;
  input wire [CL2_MSHR_W-1:0] pipe_p4_join_mshr;

  // READS
  input wire [CL2_MSHR_W-1:0] arb_pick_mshr;
  output reg [MSHRS-1:0] joiners_left;  // the entry has joiners left
  output wire join_last_send;  // the send at P4 answers the last requester
  output wire [MSHRS*CL2_SRC_W-1:0] cur_src_flat;
  output wire [MSHRS*CL2_NSRC-1:0] cur_src_hot;  // cur_src_flat decoded, from flops
  output wire rd_crit;
  output wire [CL2_TXN_W-1:0] rd_txn;
  output wire [CL2_TRACKER_W-1:0] rd_tracker;
  output wire [MSHRS-1:0] mshr_join_ok;

  // JOIN TABLE
  reg     [        JOINS-1:0] join_vec_q;
  reg     [        JOINS-1:0] join_vec_d;
  reg     [    CL2_TXN_W-1:0] join_txn_q [0:JOINS-1];
  reg     [CL2_TRACKER_W-1:0] join_trk_q [0:JOINS-1];
  reg                         join_crit_q[0:JOINS-1];

  // CURRENT REQUESTER
  // Once the first grant has gone, the entry answers its joined requesters
  // one send at a time, lowest core first.
  reg     [   CL2_CORE_W-1:0] next_core  [0:MSHRS-1];
  reg     [    CL2_SRC_W-1:0] cur_src    [0:MSHRS-1];
  integer                     i;
  integer                     c;

  always @(*) begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      joiners_left[i] = (join_vec_q[i*CL2_NCORE+:CL2_NCORE] != {CL2_NCORE{1'b0}});
      next_core[i] = {CL2_CORE_W{1'b0}};
      for (c = CL2_NCORE - 1; c >= 0; c = c - 1) begin
        if (join_vec_q[i*CL2_NCORE+c]) begin
          next_core[i] = c[CL2_CORE_W-1:0];
        end
      end
      cur_src[i] = (first_vec[i] && joiners_left[i]) ?
          {{(CL2_SRC_W - CL2_CORE_W) {1'b0}}, next_core[i]} :
          src_flat[i*CL2_SRC_W+:CL2_SRC_W];
    end
  end

  genvar g;
  generate
    for (g = 0; g < MSHRS; g = g + 1) begin : g_flat
      assign cur_src_flat[g*CL2_SRC_W+:CL2_SRC_W] = cur_src[g];
    end
  endgenerate

  // SEND AT P4
  wire [CL2_NCORE-1:0] p4_join_left = join_vec_q[pipe_p4_mshr*CL2_NCORE+:CL2_NCORE] &
      ~((first_vec[pipe_p4_mshr] ? {{(CL2_NCORE - 1) {1'b0}}, 1'b1} : {CL2_NCORE{1'b0}}) <<
      next_core[pipe_p4_mshr]);

  assign join_last_send = (p4_join_left == {CL2_NCORE{1'b0}});

  // TABLE UPDATE
  always @(*) begin
    join_vec_d = join_vec_q;
    if (pipe_p4_join) begin
      join_vec_d[{pipe_p4_join_mshr, pipe_p4_core}] = 1'b1;
    end
    if (pipe_p4_mshr_v && pipe_p4_sent) begin
      join_vec_d[pipe_p4_mshr*CL2_NCORE+:CL2_NCORE] = p4_join_left;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_vec_q <= {JOINS{1'b0}};
    end else begin
      join_vec_q <= join_vec_d;
    end
  end

  always @(posedge clk) begin
    if (pipe_p4_join) begin
      join_txn_q[{pipe_p4_join_mshr, pipe_p4_core}] <= txn_flat[pipe_p4_mshr*CL2_TXN_W+:CL2_TXN_W];
      join_trk_q[{
        pipe_p4_join_mshr, pipe_p4_core
      }] <= trk_flat[pipe_p4_mshr*CL2_TRACKER_W+:CL2_TRACKER_W];
      join_crit_q[{pipe_p4_join_mshr, pipe_p4_core}] <= crit_vec[pipe_p4_mshr];
    end
  end

  // DECODED CURRENT REQUESTER
  // The lowest joined core and the joined flag are registered from the next
  // table state and the next first flag, so cur_src_hot equals the decode of
  // cur_src_flat in every cycle without the priority encoder behind it.
  reg [MSHRS-1:0] joined_q;
  reg [MSHRS-1:0] joined_d;
  reg [CL2_NCORE-1:0] join_low_q[0:MSHRS-1];
  reg [CL2_NCORE-1:0] join_low_d[0:MSHRS-1];
  reg [CL2_NCORE-1:0] join_row;

  always @(*) begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      join_row = join_vec_d[i*CL2_NCORE+:CL2_NCORE];
      joined_d[i] = first_next[i] && (join_row != {CL2_NCORE{1'b0}});
      join_low_d[i] = join_row & ~(join_row - {{(CL2_NCORE - 1) {1'b0}}, 1'b1});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      joined_q <= {MSHRS{1'b0}};
    end else begin
      joined_q <= joined_d;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      join_low_q[i] <= join_low_d[i];
    end
  end

  generate
    for (g = 0; g < MSHRS; g = g + 1) begin : g_hot
      assign cur_src_hot[g*CL2_NSRC+:CL2_NSRC] = joined_q[g] ?
          {{(CL2_NSRC - CL2_NCORE) {1'b0}}, join_low_q[g]} : src_hot_flat[g*CL2_NSRC+:CL2_NSRC];
    end
  endgenerate

  // JOIN WINDOW
  // Open on a ReadShared miss holding its way until its first grant, its
  // install or a fill error, and never while an operation of the entry is in
  // the pipeline or its fill forward is armed.
  reg [MSHRS-1:0] join_ok;

  always @(*) begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      join_ok[i] = valid_vec[i] && miss_vec[i] && pin_vec[i] && !first_vec[i] &&
          !installed_vec[i] && !inpipe_vec[i] && !fill_err_vec[i] && !vsrc_vec[i] &&
          (opcode_flat[i*CL2_REQ_OP_W+:CL2_REQ_OP_W] == CL2_REQ_READ_SHARED) &&
          from_core_vec[i] && !(fwd_armed && (fwd_mshr == i[CL2_MSHR_W-1:0])) &&
          !join_vec_q[{i[CL2_MSHR_W-1:0], pipe_p4_core}] &&
          (src_flat[i*CL2_SRC_W+:CL2_SRC_W] != {{(CL2_SRC_W - CL2_CORE_W) {1'b0}}, pipe_p4_core});
    end
  end

  assign mshr_join_ok = join_ok;

  // P0 READ
  wire [CL2_MSHR_W+CL2_CORE_W-1:0] rd_join = {arb_pick_mshr, next_core[arb_pick_mshr]};
  wire rd_joined = first_vec[arb_pick_mshr] && joiners_left[arb_pick_mshr];

  assign rd_crit = rd_joined ? join_crit_q[rd_join] : crit_vec[arb_pick_mshr];
  assign rd_txn = rd_joined ? join_txn_q[rd_join] : txn_flat[arb_pick_mshr*CL2_TXN_W+:CL2_TXN_W];
  assign rd_tracker = rd_joined ? join_trk_q[rd_join] :
      trk_flat[arb_pick_mshr*CL2_TRACKER_W+:CL2_TRACKER_W];

endmodule
