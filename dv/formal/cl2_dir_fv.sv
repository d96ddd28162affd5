module cl2_dir_fv (
    input wire clk,
    input wire rst_n,

    // REQUEST DECISION
    input wire        req_v_p4,
    input wire        req_new_p4,
    input wire [ 1:0] req_opcode_p4,
    input wire [ 3:0] req_src_p4,
    input wire        req_early_p4,
    input wire [ 3:0] req_early_way_p4,
    input wire        req_ar_p4,
    input wire        req_lbhit_p4,
    input wire        req_io_p4,
    input wire        req_pf_p4,
    input wire        req_unsupp_p4,
    input wire        req_misalign_p4,
    input wire        hit_p4,
    input wire [ 3:0] hit_way_p4,
    input wire [12:0] hdir_p4,
    input wire [15:0] pins_p4,
    input wire        busy_p4,
    input wire        tail_join_ok_p4,
    input wire        reader_wait_p4,
    input wire        vic_hit_p4,
    input wire        vfix_p4,
    input wire        vic_takeable_p4,
    input wire        vic_any_free,
    input wire        vfound_p4,
    input wire        found_exact_p4,
    input wire        vvalid_p4,
    input wire        wake_now_p4,
    input wire        vic_retire,

    // MAINTENANCE DECISION
    input wire       mnt_v_p4,
    input wire       mnt_new_p4,
    input wire [2:0] mnt_op_p4,
    input wire [8:0] mnt_set_p3,
    input wire       mnt_first_way_p3,
    input wire       mnt_way_op_p3,
    input wire [7:0] mnt_vic_valid,
    input wire [303:0] mnt_vic_line_flat,
    input wire [8:0] mnt_set_p4,
    input wire       mnt_hold_p4,

    // SNOOP RESPONSES, WRITEBACKS AND EVICTS
    input wire         v_p3,
    input wire         srsp_p3,
    input wire [  2:0] sop_p3,
    input wire [  5:0] stag_p3,
    input wire [  2:0] core_p2,
    input wire         hit_p3,
    input wire         vfix_p3,
    input wire [  3:0] hit_way_p3,
    input wire [ 15:0] hit_vec_p3,
    input wire [207:0] drow_cmp_p3,
    input wire         vic_match_any_p3,
    input wire         lbb_busy_p3,
    input wire         snp_match_p3,
    input wire         snp_inval_p3,
    input wire         v_p4,
    input wire         srsp_p4,
    input wire [  2:0] sop_p4,
    input wire [  5:0] stag_p4,
    input wire [  2:0] core_p4,
    input wire [ 37:0] line_p4,
    input wire [  5:0] txn_p4,
    input wire         merge_hit_p4,
    input wire [  4:0] merge_mshr_p4,
    input wire         snooper_hit_p4,
    input wire [  4:0] snooper_p4,
    input wire [ 31:0] mshr_inpipe,
    input wire         lbb_busy,
    input wire [  7:0] snp_core_busy,
    input wire [303:0] snp_busy_line_flat,
    input wire         snp_last_p3,
    input wire [  1:0] req_opcode_p3,
    input wire         mshr_sfwd_ok,
    input wire [  2:0] req_core_p3
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  function automatic exclusive;
    input [CL2_DIR_W-1:0] entry;
    begin
      exclusive = !entry[CL2_DIR_OWNER_V] ||
          (entry[CL2_DIR_SHARER_LSB+:CL2_NCORE] == {CL2_NCORE{1'b0}});
    end
  endfunction

  function automatic [CL2_NCORE-1:0] holders;
    input [CL2_DIR_W-1:0] entry;
    begin
      holders = entry[CL2_DIR_SHARER_LSB+:CL2_NCORE] | (entry[CL2_DIR_OWNER_V] ?
          ({{(CL2_NCORE - 1) {1'b0}}, 1'b1} << entry[CL2_DIR_OWNER_LSB+:CL2_CORE_W]) :
          {CL2_NCORE{1'b0}});
    end
  endfunction

  // UNITS
  wire dec_amo, dec_rmw_miss, dec_drop, dec_rmw, dec_join, dec_chain, dec_wait_victim;
  wire dec_wait_take, dec_wait_way, dec_replay, dec_grant, dec_data, dec_upgrade, dec_snoop;
  wire dec_alloc, dec_noway, dec_evict, dec_take, dec_ar_defer, dec_early_use, dec_shared;
  wire dec_release;
  wire [1:0] dec_amo_status;
  wire [CL2_DIR_W-1:0] dec_grant_dir;
  wire [7:0] dec_snp_targets;
  wire dec_snp_opcode;

  cl2_bank_decide #(
      .HAS_ATOMICS(1)
  ) u_decide (
      .req_v_p4        (req_v_p4),
      .req_new_p4      (req_new_p4),
      .req_opcode_p4   (req_opcode_p4),
      .req_src_p4      (req_src_p4),
      .req_early_p4    (req_early_p4),
      .req_early_way_p4(req_early_way_p4),
      .req_ar_p4       (req_ar_p4),
      .req_lbhit_p4    (req_lbhit_p4),
      .req_io_p4       (req_io_p4),
      .req_pf_p4       (req_pf_p4),
      .req_unsupp_p4   (req_unsupp_p4),
      .req_misalign_p4 (req_misalign_p4),
      .hit_p4          (hit_p4),
      .hit_way_p4      (hit_way_p4),
      .hdir_p4         (hdir_p4),
      .pins_p4         (pins_p4),
      .busy_p4         (busy_p4),
      .tail_join_ok_p4 (tail_join_ok_p4),
      .reader_wait_p4  (reader_wait_p4),
      .vic_hit_p4      (vic_hit_p4),
      .vfix_p4         (vfix_p4),
      .vic_takeable_p4 (vic_takeable_p4),
      .vic_any_free    (vic_any_free),
      .vfound_p4       (vfound_p4),
      .found_exact_p4  (found_exact_p4),
      .vvalid_p4       (vvalid_p4),
      .wake_now_p4     (wake_now_p4),
      .vic_retire      (vic_retire),
      .dec_amo         (dec_amo),
      .dec_rmw_miss    (dec_rmw_miss),
      .dec_drop        (dec_drop),
      .dec_amo_status  (dec_amo_status),
      .dec_rmw         (dec_rmw),
      .dec_join        (dec_join),
      .dec_chain       (dec_chain),
      .dec_wait_victim (dec_wait_victim),
      .dec_wait_take   (dec_wait_take),
      .dec_wait_way    (dec_wait_way),
      .dec_replay      (dec_replay),
      .dec_grant       (dec_grant),
      .dec_data        (dec_data),
      .dec_upgrade     (dec_upgrade),
      .dec_snoop       (dec_snoop),
      .dec_alloc       (dec_alloc),
      .dec_noway       (dec_noway),
      .dec_evict       (dec_evict),
      .dec_take        (dec_take),
      .dec_ar_defer    (dec_ar_defer),
      .dec_early_use   (dec_early_use),
      .dec_shared      (dec_shared),
      .dec_release     (dec_release),
      .dec_grant_dir   (dec_grant_dir),
      .dec_snp_targets (dec_snp_targets),
      .dec_snp_opcode  (dec_snp_opcode)
  );

  wire mnt_done, mnt_chain, mnt_wait_victim, mnt_wait_set, mnt_wait_way, mnt_replay;
  wire mnt_snoop, mnt_scrub, mnt_vic, mnt_vic_dirty, mnt_inval, mnt_dir_we;
  wire [7:0] mnt_snp_targets;
  wire mnt_snp_opcode;
  wire [CL2_DIR_W-1:0] mnt_dir;

  wire mnt_first_way_p4, mnt_abort_p4;
  wire [2:0] mnt_vset_idx_p4;

  cl2_bank_mnt u_mnt (
      .clk            (clk),
      .v_p3           (v_p3),
      .set_p3         (mnt_set_p3),
      .first_way_p3   (mnt_first_way_p3),
      .way_op_p3      (mnt_way_op_p3),
      .vic_valid      (mnt_vic_valid),
      .vic_line_flat  (mnt_vic_line_flat),
      .mnt_v_p4       (mnt_v_p4),
      .mnt_new_p4     (mnt_new_p4),
      .mnt_op_p4      (mnt_op_p4),
      .set_p4         (mnt_set_p4),
      .mnt_hold_p4    (mnt_hold_p4),
      .mnt_first_way_p4(mnt_first_way_p4),
      .mnt_abort_p4   (mnt_abort_p4),
      .mnt_vset_idx_p4(mnt_vset_idx_p4),
      .hit_p4         (hit_p4),
      .hdir_p4        (hdir_p4),
      .pinned_p4      (pins_p4[hit_way_p4]),
      .busy_p4        (busy_p4),
      .vic_hit_p4     (vic_hit_p4),
      .vic_any_free   (vic_any_free),
      .wake_now_p4    (wake_now_p4),
      .mnt_done       (mnt_done),
      .mnt_chain      (mnt_chain),
      .mnt_wait_victim(mnt_wait_victim),
      .mnt_wait_set   (mnt_wait_set),
      .mnt_wait_way   (mnt_wait_way),
      .mnt_replay     (mnt_replay),
      .mnt_snoop      (mnt_snoop),
      .mnt_snp_targets(mnt_snp_targets),
      .mnt_snp_opcode (mnt_snp_opcode),
      .mnt_scrub      (mnt_scrub),
      .mnt_vic        (mnt_vic),
      .mnt_vic_dirty  (mnt_vic_dirty),
      .mnt_inval      (mnt_inval),
      .mnt_dir_we     (mnt_dir_we),
      .mnt_dir        (mnt_dir)
  );

  wire srp_write_p3, srp_sfwd_p3, srp_go_p4, srp_retry_p4, srp_retry_release_p4, srp_snp_p4;
  wire srp_vsnp_p4, srp_data_p4, srp_dir_we_p4, srp_wb_vic_p4, srp_merge_p4;
  wire srp_lbb_we_p4, srp_sfwd_p4, srp_wback_p4, srp_wback_hold_p4, srp_proto_err_p4;
  wire [CL2_DIR_W-1:0] srp_dir_p4;
  wire [4:0] srp_lbb_idx_p4;
  wire [2:0] srp_sfwd_opcode_p4;
  wire [5:0] srp_wback_txn_p4;
  wire [7:0] srp_wback_held;

  cl2_bank_srsp u_srsp (
      .clk                 (clk),
      .rst_n               (rst_n),
      .v_p3                (v_p3),
      .srsp_p3             (srsp_p3),
      .sop_p3              (sop_p3),
      .stag_p3             (stag_p3),
      .core_p2             (core_p2),
      .hit_p3              (hit_p3),
      .hit_way_p3          (hit_way_p3),
      .hit_vec_p3          (hit_vec_p3),
      .drow_cmp_p3         (drow_cmp_p3),
      .vic_match_any_p3    (vic_match_any_p3),
      .vfix_p3             (vfix_p3),
      .lbb_busy_p3         (lbb_busy_p3),
      .snp_match_p3        (snp_match_p3),
      .snp_inval_p3        (snp_inval_p3),
      .v_p4                (v_p4),
      .srsp_p4             (srsp_p4),
      .sop_p4              (sop_p4),
      .stag_p4             (stag_p4),
      .core_p4             (core_p4),
      .line_p4             (line_p4),
      .txn_p4              (txn_p4),
      .hit_p4              (hit_p4),
      .vic_hit_p4          (vic_hit_p4),
      .merge_hit_p4        (merge_hit_p4),
      .merge_mshr_p4       (merge_mshr_p4),
      .snooper_hit_p4      (snooper_hit_p4),
      .snooper_p4          (snooper_p4),
      .mshr_inpipe         (mshr_inpipe),
      .lbb_busy            (lbb_busy),
      .snp_core_busy       (snp_core_busy),
      .snp_busy_line_flat  (snp_busy_line_flat),
      .snp_last_p3         (snp_last_p3),
      .req_opcode_p3       (req_opcode_p3),
      .mshr_sfwd_ok        (mshr_sfwd_ok),
      .req_core_p3         (req_core_p3),
      .srp_write_p3        (srp_write_p3),
      .srp_sfwd_p3         (srp_sfwd_p3),
      .srp_go_p4           (srp_go_p4),
      .srp_retry_p4        (srp_retry_p4),
      .srp_retry_release_p4(srp_retry_release_p4),
      .srp_snp_p4          (srp_snp_p4),
      .srp_vsnp_p4         (srp_vsnp_p4),
      .srp_data_p4         (srp_data_p4),
      .srp_dir_we_p4       (srp_dir_we_p4),
      .srp_dir_p4          (srp_dir_p4),
      .srp_wb_vic_p4       (srp_wb_vic_p4),
      .srp_merge_p4        (srp_merge_p4),
      .srp_lbb_we_p4       (srp_lbb_we_p4),
      .srp_lbb_idx_p4      (srp_lbb_idx_p4),
      .srp_sfwd_p4         (srp_sfwd_p4),
      .srp_sfwd_opcode_p4  (srp_sfwd_opcode_p4),
      .srp_wback_p4        (srp_wback_p4),
      .srp_wback_hold_p4   (srp_wback_hold_p4),
      .srp_wback_txn_p4    (srp_wback_txn_p4),
      .srp_wback_held      (srp_wback_held),
      .srp_proto_err_p4    (srp_proto_err_p4)
  );

  // ENVIRONMENT
  // The entries read at P3 and P4 are exclusive, and the response that forwards data
  // to a ReadShared comes from the line's owner, because a ReadShared snoops
  // only the owner.
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    assume (rst_n == started);
    assume (exclusive(hdir_p4));
    assume (exclusive(drow_cmp_p3[hit_way_p3*CL2_DIR_W+:CL2_DIR_W]));
    if (srp_sfwd_p4 && u_srsp.req_rs_q) begin
      assume (u_srsp.self_owner_p4);
    end
  end

  // DIRECTORY WRITES
  // Every entry written keeps ownership exclusive, and a grant makes its
  // requester the owner only when no other core holds the line.
  wire [CL2_NCORE-1:0] self_bit = {{(CL2_NCORE - 1) {1'b0}}, 1'b1} << req_src_p4[2:0];

  always @(*) begin
    if (rst_n) begin
      if (dec_grant) begin
        assert (exclusive(dec_grant_dir));
      end
      if (dec_grant && dec_grant_dir[CL2_DIR_OWNER_V] && !req_io_p4) begin
        assert ((holders(hdir_p4) & ~self_bit) == {CL2_NCORE{1'b0}});
        assert (dec_grant_dir[CL2_DIR_OWNER_LSB+:CL2_CORE_W] == req_src_p4[2:0]);
      end
      if (mnt_dir_we) begin
        assert (exclusive(mnt_dir));
      end
      if (srp_go_p4 && srp_dir_we_p4) begin
        assert (exclusive(srp_dir_p4));
      end
    end
  end

endmodule
