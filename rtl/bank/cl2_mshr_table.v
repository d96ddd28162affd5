// Request payload and directory copy of every MSHR entry.
module cl2_mshr_table #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512,
    parameter integer MSHRS = 32
) (
    clk,
    free_v,
    pipe_p0_alloc_mshr,
    pipe_p0_line,
    pipe_p0_crit,
    pipe_p0_opcode,
    pipe_p0_src,
    pipe_p0_txn,
    pipe_p0_alloc_trk_idx,
    pipe_p0_mop,
    pipe_p0_mway,
    pipe_p4_mshr_v,
    pipe_p4_mshr,
    pipe_p4_relink,
    pipe_p4_line,
    pipe_p4_wait_mshr,
    pipe_p4_pred,
    pipe_p4_wait_victim,
    pipe_p4_take,
    pipe_p4_victim,
    pipe_p4_pin,
    pipe_p4_way,
    pipe_p4_miss,
    pipe_p4_rmw,
    pipe_p4_dir_final,
    pipe_p4_merge,
    pipe_p4_merge_mshr,
    pipe_p4_merge_data,
    pipe_p4_core,
    pipe_p4_join,
    pipe_p4_join_mshr,
    mrg_done_v,
    mrg_done_mshr,
    mrg_done_write,
    line_flat,
    crit_vec,
    opcode_flat,
    src_flat,
    src_hot_flat,
    txn_flat,
    trk_flat,
    wait_mshr_flat,
    wait_victim_flat,
    way_flat,
    arb_pick_mshr,
    rd_dir,
    rd_mop,
    rd_mway
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  /* verilator lint_off UNUSEDSIGNAL */  // the bank hash ignores bank bits above the bank count
  `include "cl2_defs.vh"
  `include "cl2_geom.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  // PORTS
  input wire clk;

  // ALLOCATION AT P0
  // The free entry is written in every cycle that has one, so the write
  // enable does not wait for the allocation decision at P0. An entry that
  // is not allocated holds nothing that is read.
  input wire free_v;
  input wire [CL2_MSHR_W-1:0] pipe_p0_alloc_mshr;
  input wire [CL2_LA_W-1:0] pipe_p0_line;
  input wire pipe_p0_crit;
  input wire [CL2_REQ_OP_W-1:0] pipe_p0_opcode;
  input wire [CL2_SRC_W-1:0] pipe_p0_src;
  input wire [CL2_TXN_W-1:0] pipe_p0_txn;
  input wire [CL2_TRACKER_W-1:0] pipe_p0_alloc_trk_idx;
  input wire [CL2_MOP_W-1:0] pipe_p0_mop;
  input wire [CL2_WAY_W-1:0] pipe_p0_mway;

  // P4 OUTCOME
  input wire pipe_p4_mshr_v;
  input wire [CL2_MSHR_W-1:0] pipe_p4_mshr;
  input wire pipe_p4_relink;
  input wire [CL2_LA_W-1:0] pipe_p4_line;
  input wire pipe_p4_wait_mshr;
  input wire [CL2_MSHR_W-1:0] pipe_p4_pred;
  input wire pipe_p4_wait_victim;
  input wire pipe_p4_take;
  input wire [CL2_VICTIM_W-1:0] pipe_p4_victim;
  input wire pipe_p4_pin;
  input wire [CL2_WAY_W-1:0] pipe_p4_way;
  input wire pipe_p4_miss;
  input wire pipe_p4_rmw;
  input wire [CL2_DIR_W-1:0] pipe_p4_dir_final;
  input wire pipe_p4_merge;
  input wire [CL2_MSHR_W-1:0] pipe_p4_merge_mshr;
  input wire pipe_p4_merge_data;
  input wire [CL2_CORE_W-1:0] pipe_p4_core;
  input wire pipe_p4_join;
  input wire [CL2_MSHR_W-1:0] pipe_p4_join_mshr;
  input wire mrg_done_v;
  input wire [CL2_MSHR_W-1:0] mrg_done_mshr;
  input wire mrg_done_write;

  // FIELDS OF EVERY ENTRY
  output wire [MSHRS*CL2_LA_W-1:0] line_flat;
  output reg [MSHRS-1:0] crit_vec;
  output wire [MSHRS*CL2_REQ_OP_W-1:0] opcode_flat;
  output wire [MSHRS*CL2_SRC_W-1:0] src_flat;
  output wire [MSHRS*CL2_NSRC-1:0] src_hot_flat;  // one bit per requester, none for maintenance
  output wire [MSHRS*CL2_TXN_W-1:0] txn_flat;
  output wire [MSHRS*CL2_TRACKER_W-1:0] trk_flat;
  output wire [MSHRS*CL2_MSHR_W-1:0] wait_mshr_flat;
  output wire [MSHRS*CL2_VICTIM_W-1:0] wait_victim_flat;
  output wire [MSHRS*CL2_WAY_W-1:0] way_flat;

  // P0 READ
  input wire [CL2_MSHR_W-1:0] arb_pick_mshr;
  output wire [CL2_DIR_W-1:0] rd_dir;
  output wire [CL2_MOP_W-1:0] rd_mop;
  output wire [CL2_WAY_W-1:0] rd_mway;

  // FIELDS
  reg [     CL2_LA_W-1:0] line_q   [0:MSHRS-1];
  reg [ CL2_REQ_OP_W-1:0] opcode_q [0:MSHRS-1];
  reg [    CL2_SRC_W-1:0] src_q    [0:MSHRS-1];
  reg [     CL2_NSRC-1:0] src_hot_q[0:MSHRS-1];
  reg [    CL2_TXN_W-1:0] txn_q    [0:MSHRS-1];
  reg [CL2_TRACKER_W-1:0] trk_q    [0:MSHRS-1];
  reg [   CL2_MSHR_W-1:0] wait_mi_q[0:MSHRS-1];
  reg [ CL2_VICTIM_W-1:0] wait_vi_q[0:MSHRS-1];
  reg [    CL2_WAY_W-1:0] way_q    [0:MSHRS-1];
  reg [    CL2_DIR_W-1:0] dir_q    [0:MSHRS-1];
  reg [    CL2_MOP_W-1:0] mop_q    [0:MSHRS-1];
  reg [    CL2_WAY_W-1:0] mway_q   [0:MSHRS-1];

  genvar g;
  generate
    for (g = 0; g < MSHRS; g = g + 1) begin : g_flat
      assign line_flat[g*CL2_LA_W+:CL2_LA_W]                = line_q[g];
      assign opcode_flat[g*CL2_REQ_OP_W+:CL2_REQ_OP_W]      = opcode_q[g];
      assign src_flat[g*CL2_SRC_W+:CL2_SRC_W]               = src_q[g];
      assign src_hot_flat[g*CL2_NSRC+:CL2_NSRC]             = src_hot_q[g];
      assign txn_flat[g*CL2_TXN_W+:CL2_TXN_W]               = txn_q[g];
      assign trk_flat[g*CL2_TRACKER_W+:CL2_TRACKER_W]       = trk_q[g];
      assign wait_mshr_flat[g*CL2_MSHR_W+:CL2_MSHR_W]       = wait_mi_q[g];
      assign wait_victim_flat[g*CL2_VICTIM_W+:CL2_VICTIM_W] = wait_vi_q[g];
      assign way_flat[g*CL2_WAY_W+:CL2_WAY_W]               = way_q[g];
    end
  endgenerate

  // DIRECTORY COPY
  // A join turns the single owner into sharers, so every requester gets
  // DataShared.
  reg  [CL2_DIR_W-1:0] joined_dir;
  reg  [CL2_DIR_W-1:0] merged_dir;
  wire [CL2_DIR_W-1:0] join_base_dir = dir_q[pipe_p4_join_mshr];

  always @(*) begin
    joined_dir = join_base_dir;
    joined_dir[CL2_DIR_OWNER_V] = 1'b0;
    joined_dir[CL2_DIR_SHARER_LSB+:CL2_NCORE] = join_base_dir[CL2_DIR_SHARER_LSB+:CL2_NCORE] |
        ({{(CL2_NCORE - 1) {1'b0}}, 1'b1} << pipe_p4_core) |
        ({{(CL2_NCORE - 1) {1'b0}}, join_base_dir[CL2_DIR_OWNER_V]} <<
        join_base_dir[CL2_DIR_OWNER_LSB+:CL2_CORE_W]);
  end

  always @(*) begin
    merged_dir = dir_q[pipe_p4_merge_mshr];
    merged_dir[CL2_DIR_SHARER_LSB+:CL2_NCORE] = merged_dir[CL2_DIR_SHARER_LSB+:CL2_NCORE] &
        ~({{(CL2_NCORE - 1) {1'b0}}, 1'b1} << pipe_p4_core);
    if (merged_dir[CL2_DIR_OWNER_LSB+:CL2_CORE_W] == pipe_p4_core) begin
      merged_dir[CL2_DIR_OWNER_V] = 1'b0;
    end
    if (pipe_p4_merge_data) begin
      merged_dir[CL2_DIR_DIRTY] = 1'b1;
    end
  end

  // The source is also kept decoded, so the arbiter's slot checks start
  // from flops.
  reg [CL2_NSRC-1:0] p0_src_hot;
  integer d;

  always @(*) begin
    for (d = 0; d < CL2_NSRC; d = d + 1) begin
      p0_src_hot[d] = pipe_p0_src == d[CL2_SRC_W-1:0];
    end
  end

  // UPDATE
  always @(posedge clk) begin
    if (free_v) begin
      line_q[pipe_p0_alloc_mshr]   <= pipe_p0_line;
      crit_vec[pipe_p0_alloc_mshr] <= pipe_p0_crit;
      opcode_q[pipe_p0_alloc_mshr] <= pipe_p0_opcode;
      src_q[pipe_p0_alloc_mshr]    <= pipe_p0_src;
      src_hot_q[pipe_p0_alloc_mshr] <= p0_src_hot;
      txn_q[pipe_p0_alloc_mshr]    <= pipe_p0_txn;
      trk_q[pipe_p0_alloc_mshr]    <= pipe_p0_alloc_trk_idx;
      mop_q[pipe_p0_alloc_mshr]    <= pipe_p0_mop;
      mway_q[pipe_p0_alloc_mshr]   <= pipe_p0_mway;
    end
    if (pipe_p4_mshr_v && pipe_p4_relink) begin
      line_q[pipe_p4_mshr] <= pipe_p4_line;
    end
    if (pipe_p4_mshr_v && pipe_p4_wait_mshr) begin
      wait_mi_q[pipe_p4_mshr] <= pipe_p4_pred;
    end
    if (pipe_p4_mshr_v && (pipe_p4_wait_victim || pipe_p4_take)) begin
      wait_vi_q[pipe_p4_mshr] <= pipe_p4_victim;
    end
    if (pipe_p4_mshr_v && pipe_p4_pin) begin
      way_q[pipe_p4_mshr] <= pipe_p4_way;
    end
    // A miss still waiting for a way keeps its entry too, because a failed
    // fill is answered without a way from that entry.
    if (pipe_p4_mshr_v && (pipe_p4_miss || (pipe_p4_pin && pipe_p4_rmw))) begin
      dir_q[pipe_p4_mshr] <= pipe_p4_dir_final;
    end
    // a written merge result leaves the line dirty
    if (mrg_done_v && mrg_done_write) begin
      dir_q[mrg_done_mshr][CL2_DIR_DIRTY] <= 1'b1;
    end
    if (pipe_p4_merge) begin
      dir_q[pipe_p4_merge_mshr] <= merged_dir;
    end
    if (pipe_p4_join) begin
      dir_q[pipe_p4_join_mshr] <= joined_dir;
    end
  end

  // P0 READ
  assign rd_dir  = dir_q[arb_pick_mshr];
  assign rd_mop  = mop_q[arb_pick_mshr];
  assign rd_mway = mway_q[arb_pick_mshr];

endmodule
