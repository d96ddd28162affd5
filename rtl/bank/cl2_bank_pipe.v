// Bank tag and directory pipeline, P0 issue to P4 decision.
module cl2_bank_pipe #(
    parameter integer BANKS       = 4,
    parameter integer SETS        = 512,
    parameter integer HAS_ATOMICS = 1
) (
    clk,
    rst_n,
    cfg_bank_id,
    pipe_init_done,
    xbar_req_valid,
    xbar_req_src,
    xbar_req_opcode,
    xbar_req_addr,
    xbar_req_txn,
    xbar_amo_unsupp,
    xbar_amo_misalign,
    arb_pick_valid,
    arb_pick_replay,
    arb_pick_send,
    arb_pick_install,
    arb_pick_srsp,
    arb_pick_mshr,
    arb_pick_slot,
    arb_pick_mnt,
    arb_pick_fix,
    fix_pick_line,
    fix_pick_core,
    fix_pend_v,
    fix_line_flat,
    rsp_watch_v,
    rsp_watch_line_flat,
    pipe_p4_rspd_watch,
    mnt_op,
    mnt_line,
    mnt_set,
    mnt_way,
    pipe_p0_drop,
    mshr_free_idx,
    trk_free_idx,
    pipe_p0_alloc,
    pipe_p0_alloc_mshr,
    pipe_p0_alloc_trk,
    pipe_p0_alloc_trk_idx,
    pipe_p0_line,
    pipe_p0_crit,
    pipe_p0_opcode,
    pipe_p0_src,
    pipe_p0_txn,
    mshr_rd_line,
    mshr_rd_crit,
    mshr_rd_opcode,
    mshr_rd_src,
    mshr_rd_txn,
    mshr_rd_tracker,
    mshr_rd_way,
    mshr_rd_lbsel,
    mshr_rd_fill_err,
    mshr_rd_fill_dec,
    mshr_rd_dir,
    mshr_rd_nowrite,
    mshr_rd_rmw,
    mshr_rd_mnt,
    mshr_rd_mop,
    mshr_rd_mway,
    mshr_rd_linked,
    pipe_p0_mop,
    pipe_p0_mway,
    wb_rd_opcode,
    wb_rd_line,
    wb_rd_stag,
    wb_rd_txn,
    pipe_p3_slot,
    pipe_p4_slot,
    wb_p4_data,
    mshr_line_flat,
    mshr_valid,
    mshr_linked,
    mshr_tail,
    mshr_retire,
    mshr_pin_v,
    mshr_pin_way_flat,
    mshr_miss,
    mshr_sent,
    mshr_installed,
    mshr_inpipe,
    mshr_ar_done,
    mshr_ar_free,
    snp_core_busy,
    snp_busy_line_flat,
    vic_line_flat,
    vic_valid,
    vic_any_free,
    vic_free_idx,
    vic_retire,
    ctl_part_mask,
    ctl_mask_write,
    rsp_early_ok,
    pipe_p2_early_resv,
    pipe_p3_ar,
    pipe_p3_ar_mshr,
    pipe_p3_ar_line,
    pipe_p3_ar_half,
    pipe_p4_mshr_v,
    pipe_p4_mshr,
    pipe_p4_new,
    pipe_p4_retire,
    pipe_p4_wait_mshr,
    pipe_p4_pred,
    pipe_p4_wait_victim,
    pipe_p4_victim,
    pipe_p4_wait_way,
    pipe_p4_replay,
    pipe_p4_pin,
    pipe_p4_miss,
    pipe_p4_way,
    pipe_p4_dir_final,
    pipe_p4_ar_defer,
    pipe_p4_installed,
    pipe_p4_sent,
    pipe_p4_merge,
    pipe_p4_merge_mshr,
    pipe_p4_merge_data,
    pipe_p4_core,
    pipe_p4_join,
    pipe_p4_join_mshr,
    mshr_join_ok,
    mshr_reader_wait,
    mshr_rd_vsrc,
    mshr_rd_victim,
    mshr_rd_lbhit,
    mshr_src_flat,
    mshr_sfwd_opcode,
    mshr_sfwd_ok,
    vic_takeable,
    vic_take_data,
    pipe_p4_wait_take,
    pipe_p4_take,
    pipe_p4_vic_claim,
    pipe_p4_vic_claim_idx,
    pipe_p4_vic_drop,
    pipe_p4_vic_drop_idx,
    pipe_p3_take_idx,
    pipe_p4_srsp_done,
    pipe_p4_srsp_retry,
    pipe_p4_trk_act,
    pipe_p4_trk_idx,
    pipe_p4_line,
    pipe_p4_trk_core,
    pipe_p4_trk_free,
    pipe_p4_snp_new,
    pipe_p4_snp_idx,
    pipe_p4_snp_targets,
    pipe_p4_snp_opcode,
    pipe_p4_snp_line,
    pipe_p4_snp_close,
    pipe_p4_snp_close_idx,
    pipe_p4_snp_finish,
    snp_last_p3,
    snp_match_p3,
    snp_inval_p3,
    pipe_p3_sfwd,
    pipe_p3_sfwd_idx,
    pipe_p2_snp_idx,
    pipe_p2_core,
    pipe_p3_snp_idx,
    pipe_p3_core,
    pipe_p4_vic_alloc,
    pipe_p4_vic_idx,
    pipe_p4_vic_line,
    pipe_p4_vic_holders,
    pipe_p4_vic_dirty,
    pipe_p4_vic_upd,
    pipe_p4_vic_upd_idx,
    pipe_p4_vic_upd_data,
    pipe_vic_rd_v,
    pipe_vic_rd_idx,
    pipe_p4_rspd,
    pipe_p4_rspd_early,
    pipe_p4_rspd_lb,
    pipe_p4_rspd_lbsel,
    pipe_p4_rspd_err,
    pipe_p4_rspd_dec,
    pipe_p4_rspd_ecc,
    pipe_p4_rsp_opcode,
    pipe_p4_rsp_txn,
    pipe_p4_rsp_ctag,
    pipe_p4_rsp_dest,
    pipe_p4_rsp_crit,
    pipe_p4_rspc,
    pipe_p4_rspc_status,
    pipe_p4_release_slot,
    pipe_p4_return_wback,
    pipe_p4_release_dest,
    pipe_wback_held,
    pipe_lb_re,
    pipe_lb_rsel,
    pipe_lb_raddr,
    lba_rdata,
    lbb_rdata,
    pipe_lbb_we,
    pipe_lbb_waddr,
    pipe_lbb_wdata,
    pipe_p4_lbhit,
    pipe_p4_sfwd,
    pipe_p4_sfwd_idx,
    pipe_p4_sfwd_opcode,
    dat_rd_line,
    dat_rd_corrected,
    dat_rd_uncorrectable,
    dat_rd_syndrome,
    pipe_cap_ecc_v,
    pipe_cap_ecc_uncorr,
    pipe_cap_ecc_syndrome,
    pipe_cap_ecc_line,
    pipe_dcmd_valid,
    pipe_dcmd_write,
    pipe_dcmd_set,
    pipe_dcmd_way,
    pipe_dat_wdata,
    pipe_waypred_hit,
    pipe_waypred_miss,
    pipe_proto_err,
    pipe_proto_err_line,
    pipe_p4_lookup,
    pipe_p4_lookup_hit,
    pipe_p4_src,
    pipe_pf_issue,
    pipe_pf_useful,
    pipe_pf_first_hit,
    pipe_p4_rmw,
    pipe_p4_rmw_kind,
    pipe_p4_amo_resv,
    pipe_p4_rmw_full,
    pipe_p4_rmw_nodata,
    mrg_lbb_busy,
    pipe_p4_relink,
    pipe_p4_nolink,
    pipe_p4_mnt_done,
    pipe_p4_mnt_vic,
    pipe_p4_evict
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
  input wire [CL2_BANK_ID_W-1:0] cfg_bank_id;  // tie-off

  // TAG INITIALIZATION
  output wire pipe_init_done;

  // NEW REQUEST AT P0
  input wire xbar_req_valid;
  input wire [CL2_SRC_W-1:0] xbar_req_src;
  input wire [CL2_REQ_OP_W-1:0] xbar_req_opcode;
  input wire [CL2_PA_W-1:0] xbar_req_addr;
  input wire [CL2_TXN_W-1:0] xbar_req_txn;
  input wire xbar_amo_unsupp;  // AMO operation above maxu
  input wire xbar_amo_misalign;

  // ARBITER PICK AT P0
  input wire arb_pick_valid;
  input wire arb_pick_replay;
  input wire arb_pick_send;
  input wire arb_pick_install;
  input wire arb_pick_srsp;
  input wire [CL2_MSHR_W-1:0] arb_pick_mshr;
  input wire [CL2_CORE_W-1:0] arb_pick_slot;
  output wire pipe_p0_drop;

  // DIRECTORY REPAIR AFTER AN ECC_ERR GRANT
  input wire arb_pick_fix;
  input wire [CL2_LA_W-1:0] fix_pick_line;
  input wire [CL2_CORE_W-1:0] fix_pick_core;
  input wire [3:0] fix_pend_v;
  input wire [4*CL2_LA_W-1:0] fix_line_flat;
  input wire [3:0] rsp_watch_v;
  input wire [4*CL2_LA_W-1:0] rsp_watch_line_flat;
  output wire pipe_p4_rspd_watch;

  // MAINTENANCE OPERATION TAKEN AT P0
  input wire arb_pick_mnt;
  input wire [CL2_MOP_W-1:0] mnt_op;
  input wire [CL2_LA_W-1:0] mnt_line;
  input wire [CL2_SET_W-1:0] mnt_set;
  input wire [CL2_WAY_W-1:0] mnt_way;

  // ALLOCATION AT P0
  input wire [CL2_MSHR_W-1:0] mshr_free_idx;
  input wire [CL2_TRACKER_W-1:0] trk_free_idx;
  output wire pipe_p0_alloc;
  output wire [CL2_MSHR_W-1:0] pipe_p0_alloc_mshr;
  output wire pipe_p0_alloc_trk;
  output wire [CL2_TRACKER_W-1:0] pipe_p0_alloc_trk_idx;
  output wire [CL2_LA_W-1:0] pipe_p0_line;
  output wire pipe_p0_crit;
  output wire [CL2_REQ_OP_W-1:0] pipe_p0_opcode;
  output wire [CL2_SRC_W-1:0] pipe_p0_src;
  output wire [CL2_TXN_W-1:0] pipe_p0_txn;

  // MSHR AND WRITEBACK SLOT READ AT P0
  input wire [CL2_LA_W-1:0] mshr_rd_line;
  input wire mshr_rd_crit;
  input wire [CL2_REQ_OP_W-1:0] mshr_rd_opcode;
  input wire [CL2_SRC_W-1:0] mshr_rd_src;
  input wire [CL2_TXN_W-1:0] mshr_rd_txn;
  input wire [CL2_TRACKER_W-1:0] mshr_rd_tracker;
  input wire [CL2_WAY_W-1:0] mshr_rd_way;
  input wire mshr_rd_lbsel;
  input wire mshr_rd_fill_err;
  input wire mshr_rd_fill_dec;  // the fill error was a DECERR
  input wire [CL2_DIR_W-1:0] mshr_rd_dir;
  input wire mshr_rd_nowrite;
  input wire mshr_rd_rmw;
  input wire mshr_rd_mnt;  // the entry holds a maintenance operation
  input wire [CL2_MOP_W-1:0] mshr_rd_mop;
  input wire [CL2_WAY_W-1:0] mshr_rd_mway;
  input wire mshr_rd_linked;
  output wire [CL2_MOP_W-1:0] pipe_p0_mop;
  output wire [CL2_WAY_W-1:0] pipe_p0_mway;
  input wire [CL2_SRSP_OP_W-1:0] wb_rd_opcode;
  input wire [CL2_LA_W-1:0] wb_rd_line;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CL2_STAG_W-1:0] wb_rd_stag;  // bank field already routed by the crossbar
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CL2_TXN_W-1:0] wb_rd_txn;
  output wire [CL2_CORE_W-1:0] pipe_p3_slot;
  output wire [CL2_CORE_W-1:0] pipe_p4_slot;
  input wire [CL2_LINE_W-1:0] wb_p4_data;  // registered from the slot of P3

  // MSHR AND VICTIM STATE FOR P3 AND P4
  input wire [CL2_MSHRS*CL2_LA_W-1:0] mshr_line_flat;
  input wire [CL2_MSHRS-1:0] mshr_valid;
  input wire [CL2_MSHRS-1:0] mshr_linked;
  input wire [CL2_MSHRS-1:0] mshr_tail;
  input wire mshr_retire;  // the MSHR at P4 retires
  input wire [CL2_MSHRS-1:0] mshr_pin_v;
  input wire [CL2_MSHRS*CL2_WAY_W-1:0] mshr_pin_way_flat;
  input wire [CL2_MSHRS-1:0] mshr_miss;
  input wire [CL2_MSHRS-1:0] mshr_sent;
  input wire [CL2_MSHRS-1:0] mshr_installed;
  input wire [CL2_MSHRS-1:0] mshr_inpipe;
  input wire [CL2_MSHRS-1:0] mshr_ar_done;
  input wire [CL2_MSHRS-1:0] mshr_join_ok;
  input wire [CL2_MSHRS-1:0] mshr_reader_wait;
  input wire mshr_rd_vsrc;
  input wire [CL2_VICTIM_W-1:0] mshr_rd_victim;
  input wire mshr_rd_lbhit;
  input wire [CL2_VICTIMS-1:0] vic_takeable;
  input wire [CL2_LINE_W-1:0] vic_take_data;
  input wire mshr_ar_free;
  input wire [CL2_NCORE-1:0] snp_core_busy;
  input wire [CL2_NCORE*CL2_LA_W-1:0] snp_busy_line_flat;
  input wire [CL2_VICTIMS*CL2_LA_W-1:0] vic_line_flat;
  input wire [CL2_VICTIMS-1:0] vic_valid;
  input wire vic_any_free;
  input wire [CL2_VICTIM_W-1:0] vic_free_idx;
  input wire vic_retire;

  // REQUESTER OF AN MSHR SNOOP AT P4
  input wire [CL2_MSHRS*CL2_SRC_W-1:0] mshr_src_flat;
  input wire [CL2_REQ_OP_W-1:0] mshr_sfwd_opcode;
  input wire mshr_sfwd_ok;
  input wire snp_last_p3;
  input wire snp_match_p3;
  input wire snp_inval_p3;
  output wire pipe_p3_sfwd;
  output wire [CL2_MSHR_W-1:0] pipe_p3_sfwd_idx;
  output wire [CL2_STAG_IDX_W-1:0] pipe_p2_snp_idx;
  output wire [CL2_CORE_W-1:0] pipe_p2_core;
  output wire [CL2_STAG_IDX_W-1:0] pipe_p3_snp_idx;
  output wire [CL2_CORE_W-1:0] pipe_p3_core;

  // PARTITION MASKS
  input wire [(CL2_NCORE+1)*CL2_WAYS-1:0] ctl_part_mask;
  input wire ctl_mask_write;

  // RESPONSE DATA PORT SCHEDULE
  input wire rsp_early_ok;
  output wire pipe_p2_early_resv;

  // AXI READ LAUNCH AT P3
  output wire pipe_p3_ar;
  output wire [CL2_MSHR_W-1:0] pipe_p3_ar_mshr;
  output wire [CL2_LA_W-1:0] pipe_p3_ar_line;
  output wire pipe_p3_ar_half;

  // P4 DECISION TO THE MSHR FILE
  output wire pipe_p4_mshr_v;
  output wire [CL2_MSHR_W-1:0] pipe_p4_mshr;
  output wire pipe_p4_new;
  output wire pipe_p4_retire;
  output wire pipe_p4_wait_mshr;
  output wire [CL2_MSHR_W-1:0] pipe_p4_pred;
  output wire pipe_p4_wait_victim;
  output wire [CL2_VICTIM_W-1:0] pipe_p4_victim;
  output wire pipe_p4_wait_way;
  output wire pipe_p4_replay;
  output wire pipe_p4_pin;
  output wire pipe_p4_miss;
  output wire [CL2_WAY_W-1:0] pipe_p4_way;
  output wire [CL2_DIR_W-1:0] pipe_p4_dir_final;
  output wire pipe_p4_ar_defer;
  output wire pipe_p4_installed;
  output wire pipe_p4_sent;
  output wire pipe_p4_merge;
  output wire [CL2_MSHR_W-1:0] pipe_p4_merge_mshr;
  output wire pipe_p4_merge_data;
  output wire [CL2_CORE_W-1:0] pipe_p4_core;
  output wire pipe_p4_join;
  output wire [CL2_MSHR_W-1:0] pipe_p4_join_mshr;
  output wire pipe_p4_wait_take;
  output wire pipe_p4_take;
  output wire pipe_p4_vic_claim;
  output wire [CL2_VICTIM_W-1:0] pipe_p4_vic_claim_idx;
  output wire pipe_p4_vic_drop;
  output wire [CL2_VICTIM_W-1:0] pipe_p4_vic_drop_idx;
  output wire [CL2_VICTIM_W-1:0] pipe_p3_take_idx;

  // P4 DECISION TO THE WRITEBACK SLOTS
  output wire pipe_p4_srsp_done;
  output wire pipe_p4_srsp_retry;

  // P4 DECISION TO THE TRACKER
  output wire pipe_p4_trk_act;
  output wire [CL2_TRACKER_W-1:0] pipe_p4_trk_idx;
  output wire [CL2_LA_W-1:0] pipe_p4_line;
  output wire [CL2_CORE_W-1:0] pipe_p4_trk_core;
  output wire pipe_p4_trk_free;

  // P4 DECISION TO THE SNOOP ENGINE
  output wire pipe_p4_snp_new;
  output wire [CL2_STAG_IDX_W-1:0] pipe_p4_snp_idx;
  output wire [CL2_NCORE-1:0] pipe_p4_snp_targets;
  output wire [CL2_SNP_OP_W-1:0] pipe_p4_snp_opcode;
  output wire [CL2_LA_W-1:0] pipe_p4_snp_line;
  output wire pipe_p4_snp_close;
  output wire [CL2_STAG_IDX_W-1:0] pipe_p4_snp_close_idx;
  output wire pipe_p4_snp_finish;

  // P4 DECISION TO THE VICTIM BUFFER
  output wire pipe_p4_vic_alloc;
  output wire [CL2_VICTIM_W-1:0] pipe_p4_vic_idx;
  output wire [CL2_LA_W-1:0] pipe_p4_vic_line;
  output wire [CL2_NCORE-1:0] pipe_p4_vic_holders;
  output wire pipe_p4_vic_dirty;
  output wire pipe_p4_vic_upd;
  output wire [CL2_VICTIM_W-1:0] pipe_p4_vic_upd_idx;
  output wire pipe_p4_vic_upd_data;
  output wire pipe_vic_rd_v;
  output wire [CL2_VICTIM_W-1:0] pipe_vic_rd_idx;

  // P4 DECISION TO THE RESPONSE UNIT
  output wire pipe_p4_rspd;
  output wire pipe_p4_rspd_early;
  output wire pipe_p4_rspd_lb;
  output wire pipe_p4_rspd_lbsel;
  output wire pipe_p4_rspd_err;
  output wire pipe_p4_rspd_dec;  // an I/O read whose fill returned DECERR
  output wire pipe_p4_rspd_ecc;
  output wire [CL2_RSP_OP_W-1:0] pipe_p4_rsp_opcode;
  output wire [CL2_TXN_W-1:0] pipe_p4_rsp_txn;
  output wire [CL2_CTAG_W-1:0] pipe_p4_rsp_ctag;
  output wire [CL2_SRC_W-1:0] pipe_p4_rsp_dest;
  output wire pipe_p4_rsp_crit;
  output wire pipe_p4_rspc;
  output wire [CL2_STATUS_W-1:0] pipe_p4_rspc_status;
  output wire pipe_p4_release_slot;
  output wire pipe_p4_return_wback;
  output wire [CL2_SRC_W-1:0] pipe_p4_release_dest;
  output wire [CL2_NCORE-1:0] pipe_wback_held;

  // LINE BUFFER READ AND WRITE FOR INSTALLS AND MERGES
  output wire pipe_lb_re;
  output wire pipe_lb_rsel;
  output wire [CL2_MSHR_W:0] pipe_lb_raddr;
  input wire [CL2_BEAT_W-1:0] lba_rdata;
  input wire [CL2_BEAT_W-1:0] lbb_rdata;
  output wire pipe_lbb_we;
  output wire [CL2_MSHR_W-1:0] pipe_lbb_waddr;
  output wire [CL2_LINE_W-1:0] pipe_lbb_wdata;

  // SNOOPING HITS AND SNOOP DATA FORWARDING
  output wire pipe_p4_lbhit;
  output wire pipe_p4_sfwd;
  output wire [CL2_MSHR_W-1:0] pipe_p4_sfwd_idx;
  output wire [CL2_RSP_OP_W-1:0] pipe_p4_sfwd_opcode;
  input wire [CL2_LINE_W-1:0] dat_rd_line;
  input wire dat_rd_corrected;
  input wire dat_rd_uncorrectable;
  input wire [CL2_SYNDROME_W-1:0] dat_rd_syndrome;
  output wire pipe_cap_ecc_v;
  output wire pipe_cap_ecc_uncorr;
  output wire [CL2_SYNDROME_W-1:0] pipe_cap_ecc_syndrome;
  output wire [CL2_LA_W-1:0] pipe_cap_ecc_line;

  // DATA ARRAY COMMAND, A CYCLE AHEAD OF THE ACCESS, AND WRITE DATA
  output wire pipe_dcmd_valid;
  output wire pipe_dcmd_write;
  output wire [CL2_SET_W-1:0] pipe_dcmd_set;
  output wire [CL2_WAY_W-1:0] pipe_dcmd_way;
  output wire [CL2_LINE_W-1:0] pipe_dat_wdata;

  // WAY PREDICTOR EVENTS
  output wire pipe_waypred_hit;
  output wire pipe_waypred_miss;

  // PROTOCOL ERROR
  output wire pipe_proto_err;
  output wire [CL2_LA_W-1:0] pipe_proto_err_line;

  // FIRST P4 OF A REQUEST, FOR EVENTS
  output wire pipe_p4_lookup;
  output wire pipe_p4_lookup_hit;
  output wire [CL2_SRC_W-1:0] pipe_p4_src;

  // PREFETCH EVENTS
  output wire pipe_pf_issue;
  output wire pipe_pf_useful;
  output wire pipe_pf_first_hit;  // at P4, the first demand hit on a prefetched line

  // MERGE PATH
  output wire pipe_p4_rmw;
  output wire [CL2_RMW_KIND_W-1:0] pipe_p4_rmw_kind;
  output wire pipe_p4_amo_resv;  // the AmoResult takes the data port six cycles on
  output wire pipe_p4_rmw_full;  // a whole-line write over the victim, whose word errors do not matter
  output wire pipe_p4_rmw_nodata;  // no array read, the way held no line
  input wire mrg_lbb_busy;

  // MAINTENANCE OUTCOMES
  output wire pipe_p4_relink;  // the MSHR takes the line found in its way
  output wire pipe_p4_nolink;  // the MSHR stays out of the chains and starts again
  output wire pipe_p4_mnt_done;  // a maintenance operation other than a scrub finished
  output wire pipe_p4_mnt_vic;  // a maintenance operation hands its line to a victim entry
  output wire pipe_p4_evict;  // a miss chose a valid victim

  localparam integer TAGE_W = CL2_TAG_W + 1;
  localparam integer TROW_W = CL2_WAYS * TAGE_W;
  localparam integer DROW_W = CL2_WAYS * CL2_DIR_W;
  localparam integer HROW_W = CL2_WAY_W + CL2_PLRU_W;

  // TAG INITIALIZATION
  wire init_done_q;
  wire [CL2_SET_W-1:0] init_set_q;

  cl2_pipe_init #(
      .BANKS(BANKS),
      .SETS (SETS)
  ) u_init (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done_q),
      .init_set (init_set_q)
  );

  assign pipe_init_done = init_done_q;

  // P0 TO P2
  wire v_p0;
  wire fix_p0;
  wire [CL2_LA_W-1:0] line_p0;
  wire v_p1;
  wire fix_p1;
  wire inst_p1;
  wire lbsel_p1;
  wire [CL2_MSHR_W-1:0] mshr_p1;
  wire [CL2_LA_W-1:0] line_p1;
  wire v_p2;
  wire mnt_p2;
  wire req_p2;
  wire fix_p2;
  wire new_p2;
  wire send_p2;
  wire inst_p2;
  wire srsp_p2;
  wire mayw_p2;
  wire lbhit_p2;
  wire [CL2_MSHR_W-1:0] mshr_p2;
  wire [CL2_LA_W-1:0] line_p2;
  wire crit_p2;
  wire [CL2_REQ_OP_W-1:0] opcode_p2;
  wire [CL2_SRC_W-1:0] src_p2;
  wire [CL2_TXN_W-1:0] txn_p2;
  wire [CL2_TRACKER_W-1:0] trk_p2;
  wire [CL2_WAY_W-1:0] way_p2;
  wire lbsel_p2;
  wire ferr_p2;
  wire fdec_p2;
  wire [CL2_DIR_W-1:0] dfin_p2;
  wire vsrc_p2;
  wire [CL2_VICTIM_W-1:0] vidx_p2;
  wire [CL2_SRSP_OP_W-1:0] sop_p2;
  wire [CL2_STAG_IDX_W-1:0] stag_p2;
  wire aun_p2;
  wire amis_p2;
  wire nwr_p2;
  wire rmwi_p2;
  wire mntq_p2;
  wire [CL2_MOP_W-1:0] mop_p2;
  wire [CL2_WAY_W-1:0] mway_p2;
  wire io_write_p2;
  wire [CL2_SRC_W-1:0] part_p2;

  cl2_pipe_issue #(
      .BANKS(BANKS),
      .SETS (SETS)
  ) u_issue (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_bank_id      (cfg_bank_id),
      .xbar_req_valid   (xbar_req_valid),
      .xbar_req_src     (xbar_req_src),
      .xbar_req_opcode  (xbar_req_opcode),
      .xbar_req_addr    (xbar_req_addr),
      .xbar_req_txn     (xbar_req_txn),
      .xbar_amo_unsupp  (xbar_amo_unsupp),
      .xbar_amo_misalign(xbar_amo_misalign),
      .arb_pick_valid   (arb_pick_valid),
      .arb_pick_replay  (arb_pick_replay),
      .arb_pick_send    (arb_pick_send),
      .arb_pick_install (arb_pick_install),
      .arb_pick_srsp    (arb_pick_srsp),
      .arb_pick_mshr    (arb_pick_mshr),
      .arb_pick_slot    (arb_pick_slot),
      .arb_pick_fix     (arb_pick_fix),
      .fix_pick_line    (fix_pick_line),
      .fix_pick_core    (fix_pick_core),
      .arb_pick_mnt     (arb_pick_mnt),
      .mnt_op           (mnt_op),
      .mnt_line         (mnt_line),
      .mnt_set          (mnt_set),
      .mnt_way          (mnt_way),
      .mshr_free_idx    (mshr_free_idx),
      .trk_free_idx     (trk_free_idx),
      .mshr_rd_line     (mshr_rd_line),
      .mshr_rd_crit     (mshr_rd_crit),
      .mshr_rd_opcode   (mshr_rd_opcode),
      .mshr_rd_src      (mshr_rd_src),
      .mshr_rd_txn      (mshr_rd_txn),
      .mshr_rd_tracker  (mshr_rd_tracker),
      .mshr_rd_way      (mshr_rd_way),
      .mshr_rd_lbsel    (mshr_rd_lbsel),
      .mshr_rd_fill_err (mshr_rd_fill_err),
      .mshr_rd_fill_dec (mshr_rd_fill_dec),
      .mshr_rd_dir      (mshr_rd_dir),
      .mshr_rd_nowrite  (mshr_rd_nowrite),
      .mshr_rd_rmw      (mshr_rd_rmw),
      .mshr_rd_mnt      (mshr_rd_mnt),
      .mshr_rd_mop      (mshr_rd_mop),
      .mshr_rd_mway     (mshr_rd_mway),
      .mshr_rd_linked   (mshr_rd_linked),
      .mshr_rd_vsrc     (mshr_rd_vsrc),
      .mshr_rd_victim   (mshr_rd_victim),
      .mshr_rd_lbhit    (mshr_rd_lbhit),
      .wb_rd_opcode     (wb_rd_opcode),
      .wb_rd_line       (wb_rd_line),
      .wb_rd_stag       (wb_rd_stag),
      .wb_rd_txn        (wb_rd_txn),
      .pick_drop        (pipe_p0_drop),
      .alloc_p0         (pipe_p0_alloc),
      .alloc_trk_p0     (pipe_p0_alloc_trk),
      .v_p0             (v_p0),
      .fix_p0           (fix_p0),
      .line_p0          (line_p0),
      .crit_p0          (pipe_p0_crit),
      .opcode_p0        (pipe_p0_opcode),
      .src_p0           (pipe_p0_src),
      .txn_p0           (pipe_p0_txn),
      .v_p1             (v_p1),
      .fix_p1           (fix_p1),
      .inst_p1          (inst_p1),
      .lbsel_p1         (lbsel_p1),
      .mshr_p1          (mshr_p1),
      .line_p1          (line_p1),
      .v_p2             (v_p2),
      .mnt_p2           (mnt_p2),
      .req_p2           (req_p2),
      .fix_p2           (fix_p2),
      .new_p2           (new_p2),
      .send_p2          (send_p2),
      .inst_p2          (inst_p2),
      .srsp_p2          (srsp_p2),
      .mayw_p2          (mayw_p2),
      .lbhit_p2         (lbhit_p2),
      .mshr_p2          (mshr_p2),
      .line_p2          (line_p2),
      .crit_p2          (crit_p2),
      .opcode_p2        (opcode_p2),
      .src_p2           (src_p2),
      .txn_p2           (txn_p2),
      .trk_p2           (trk_p2),
      .way_p2           (way_p2),
      .lbsel_p2         (lbsel_p2),
      .ferr_p2          (ferr_p2),
      .fdec_p2          (fdec_p2),
      .dfin_p2          (dfin_p2),
      .vsrc_p2          (vsrc_p2),
      .vidx_p2          (vidx_p2),
      .sop_p2           (sop_p2),
      .stag_p2          (stag_p2),
      .aun_p2           (aun_p2),
      .amis_p2          (amis_p2),
      .nwr_p2           (nwr_p2),
      .rmwi_p2          (rmwi_p2),
      .mntq_p2          (mntq_p2),
      .mop_p2           (mop_p2),
      .mway_p2          (mway_p2),
      .io_write_p2      (io_write_p2),
      .part_p2          (part_p2)
  );

  assign pipe_p0_mop           = mnt_op;
  assign pipe_p0_mway          = mnt_way;
  assign pipe_p0_alloc_mshr    = mshr_free_idx;
  assign pipe_p0_alloc_trk_idx = trk_free_idx;
  assign pipe_p0_line          = line_p0;

  // P3 AND P4
  wire v_p3;
  wire mnt_p3;
  wire req_p3;
  wire send_p3;
  wire inst_p3;
  wire srsp_p3;
  wire mayw_p3;
  wire lbhit_p3;
  wire [CL2_MSHR_W-1:0] mshr_p3;
  wire [CL2_LA_W-1:0] line_p3;
  wire crit_p3;
  wire [CL2_CORE_W-1:0] core_p3;
  wire [CL2_WAY_W-1:0] way_p3;
  wire lbsel_p3;
  wire ferr_p3;
  wire [CL2_VICTIM_W-1:0] vidx_p3;
  wire [CL2_SRSP_OP_W-1:0] sop_p3;
  wire [CL2_STAG_IDX_W-1:0] stag_p3;
  wire nwr_p3;
  wire set_eq_p3;
  wire way_op_p3;
  wire first_way_p3;
  wire [CL2_LA_W-1:0] cmp_line_p3;  // line_p3, or the line of a by-way operation's way
  wire amo_refused_p3;
  wire v_p4;
  wire mnt_p4;
  wire req_p4;
  wire fix_p4;
  wire new_p4;
  wire send_p4;
  wire inst_p4;
  wire srsp_p4;
  wire lbhit_p4;
  wire [CL2_MSHR_W-1:0] mshr_p4;
  wire [CL2_LA_W-1:0] line_p4;
  wire crit_p4;
  wire [CL2_REQ_OP_W-1:0] opcode_p4;
  wire [CL2_SRC_W-1:0] src_p4;
  wire [CL2_TXN_W-1:0] txn_p4;
  wire [CL2_TRACKER_W-1:0] trk_p4;
  wire [CL2_WAY_W-1:0] way_p4;
  wire lbsel_p4;
  wire ferr_p4;
  wire fdec_p4;
  wire [CL2_DIR_W-1:0] dfin_p4;
  wire vsrc_p4;
  wire [CL2_VICTIM_W-1:0] vidx_p4;
  wire [CL2_SRSP_OP_W-1:0] sop_p4;
  wire [CL2_STAG_IDX_W-1:0] stag_p4;
  wire aun_p4;
  wire amis_p4;
  wire nwr_p4;
  wire rmwi_p4;
  wire mntq_p4;
  wire [CL2_MOP_W-1:0] mop_p4;
  wire in_p4;
  wire io_p4;
  wire pf_p4;
  wire core_src_p4;
  wire [CL2_SRC_W-1:0] part_p4;
  wire ar_p4;
  wire mask_write_p4;
  wire hold_set_p3;
  wire hold_line_p4;
  wire hold_set_p4;

  wire [CL2_SET_W-1:0] set_p0 = cl2_set_of(line_p0);
  wire [CL2_SET_W-1:0] set_p1 = cl2_set_of(line_p1);
  wire [CL2_SET_W-1:0] set_p2 = cl2_set_of(line_p2);
  wire [CL2_SET_W-1:0] set_p3 = cl2_set_of(line_p3);
  wire [CL2_SET_W-1:0] set_p4 = cl2_set_of(line_p4);
  wire [CL2_CORE_W-1:0] core_p4 = src_p4[CL2_CORE_W-1:0];

  // ARRAY WRITES AT P4
  // Every tag, directory and hint write happens at P4, so P4 is the single
  // point where operations take effect in issue order.
  wire tag_we_p4;
  wire dir_we_p4;
  wire [DROW_W-1:0] dir_wrow_p4;
  wire hint_we_p4;
  wire hint_early_we_p4;
  wire [HROW_W-1:0] hint_wrow_p4;
  wire [TAGE_W-1:0] tag_went_p4;
  wire [CL2_WAY_W-1:0] tag_wway_p4;
  wire [TAGE_W-1:0] tag_wentry_p4;

  // MAINTENANCE OUTCOMES AT P4
  wire mnt_done;
  wire mnt_chain;
  wire mnt_wait_victim;
  wire mnt_wait_set;
  wire mnt_wait_way;
  wire mnt_replay;
  wire mnt_snoop;
  wire [CL2_NCORE-1:0] mnt_snp_targets;
  wire [CL2_SNP_OP_W-1:0] mnt_snp_opcode;
  wire mnt_scrub;
  wire mnt_vic;
  wire mnt_vic_dirty;
  wire mnt_inval;
  wire mnt_dir_we;
  wire [CL2_DIR_W-1:0] mnt_dir;

  // TAG, DIRECTORY AND HINT ROWS
  wire [TROW_W-1:0] trow_p2;
  wire [CL2_WAY_W-1:0] mru_p2;
  wire [TROW_W-1:0] trow_ins_p3;
  wire [DROW_W-1:0] drow_cmp_p3;
  wire [CL2_PLRU_W-1:0] prow_cmp_p3;
  wire [TROW_W-1:0] trow_p4;
  wire [DROW_W-1:0] drow_p4;
  wire [CL2_PLRU_W-1:0] prow_p4;

  cl2_bank_rows #(
      .BANKS(BANKS),
      .SETS (SETS)
  ) u_rows (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done_q),
      .init_set        (init_set_q),
      .v_p0            (v_p0),
      .set_p0          (set_p0),
      .set_p1          (set_p1),
      .set_p2          (set_p2),
      .set_p4          (set_p4),
      .set_eq_p3       (set_eq_p3),
      .tag_we_p4       (tag_we_p4),
      .tag_way_p4      (tag_wway_p4),
      .tag_entry_p4    (tag_wentry_p4),
      .tag_ins_we_p4   (in_p4),
      .tag_ins_way_p4  (way_p4),
      .tag_ins_entry_p4(tag_went_p4),
      .dir_we_p4       (dir_we_p4),
      .dir_wrow_p4     (dir_wrow_p4),
      .hint_we_p4      (hint_we_p4),
      .hint_early_we_p4(hint_early_we_p4),
      .hint_wrow_p4    (hint_wrow_p4),
      .trow_p2         (trow_p2),
      .mru_p2          (mru_p2),
      .trow_ins_p3     (trow_ins_p3),
      .drow_cmp_p3     (drow_cmp_p3),
      .prow_cmp_p3     (prow_cmp_p3),
      .trow_p4         (trow_p4),
      .drow_p4         (drow_p4),
      .prow_p4         (prow_p4)
  );

  // TAG COMPARE, MATCHES AND VICTIM CHOICE
  wire [CL2_WAYS-1:0] hit_vec_p3;
  wire hit_p3;
  wire [CL2_WAY_W-1:0] hit_way_p3;
  wire line_match_any_p3;
  wire vic_match_any_p3;
  wire vfix_p3;
  wire [CL2_WAY_W-1:0] vway_p3;
  wire vvalid_p3;
  wire hit_p4;
  wire [CL2_WAY_W-1:0] hit_way_p4;
  wire [CL2_DIR_W-1:0] hdir_p4;
  wire [CL2_WAYS-1:0] pins_p4;
  wire found_exact_p4;
  wire busy_p4;
  wire [CL2_MSHR_W-1:0] tail_p4;
  wire merge_hit_p4;
  wire [CL2_MSHR_W-1:0] merge_mshr_p4;
  wire snooper_hit_p4;
  wire [CL2_MSHR_W-1:0] snooper_p4;
  wire vic_hit_p4;
  wire vfix_p4;
  wire [CL2_VICTIM_W-1:0] vic_hit_idx_p4;
  wire [CL2_WAY_W-1:0] vway_p4;
  wire vfound_p4;
  wire vvalid_p4;
  wire [CL2_LA_W-1:0] vline_p4;
  wire [CL2_DIR_W-1:0] vdir_p4;
  wire [CL2_NCORE-1:0] vholders_p4;
  wire dec_evict;
  wire [CL2_WAYS-1:0] clear_p3;  // way cleared at P4 by a maintenance operation

  cl2_bank_match #(
      .BANKS(BANKS),
      .SETS (SETS)
  ) u_match (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_bank_id      (cfg_bank_id),
      .srsp_p2          (srsp_p2),
      .mshr_p2          (mshr_p2),
      .set_p2           (set_p2),
      .line_p2          (line_p2),
      .first_way_p3     (first_way_p3),
      .relink_p4        (pipe_p4_relink),
      .srsp_p3          (srsp_p3),
      .mshr_p3          (mshr_p3),
      .line_p3          (cmp_line_p3),
      .part_p2          (part_p2),
      .trow_ins_p3      (trow_ins_p3),
      .clear_p3         (clear_p3),
      .prow_cmp_p3      (prow_cmp_p3),
      .v_p4             (v_p4),
      .req_p4           (req_p4 || mnt_p4),
      .line_p4          (line_p4),
      .set_eq_p3        (set_eq_p3),
      .part_p4          (part_p4),
      .evict_p4         (dec_evict),
      .mvic_p4          (mnt_vic),
      .trow_p4          (trow_p4),
      .drow_p4          (drow_p4),
      .drow_cmp_p3      (drow_cmp_p3),
      .mshr_line_flat   (mshr_line_flat),
      .mshr_valid       (mshr_valid),
      .mshr_linked      (mshr_linked),
      .mshr_tail        (mshr_tail),
      .mshr_p4_v        (pipe_p4_mshr_v),
      .mshr_p4          (pipe_p4_mshr),
      .pin_p4           (pipe_p4_pin),
      .pin_way_p4       (pipe_p4_way),
      .retire_p4        (mshr_retire),
      .mshr_pin_v       (mshr_pin_v),
      .mshr_pin_way_flat(mshr_pin_way_flat),
      .mshr_miss        (mshr_miss),
      .mshr_sent        (mshr_sent),
      .mshr_installed   (mshr_installed),
      .vic_line_flat    (vic_line_flat),
      .vic_valid        (vic_valid),
      .vic_free_idx     (vic_free_idx),
      .ctl_part_mask    (ctl_part_mask),
      .hit_vec_p3       (hit_vec_p3),
      .hit_p3           (hit_p3),
      .hit_way_p3       (hit_way_p3),
      .line_match_any_p3(line_match_any_p3),
      .vic_match_any_p3 (vic_match_any_p3),
      .vfix_p3          (vfix_p3),
      .vway_p3          (vway_p3),
      .vvalid_p3        (vvalid_p3),
      .hit_p4           (hit_p4),
      .hit_way_p4       (hit_way_p4),
      .hdir_p4          (hdir_p4),
      .pins_p4          (pins_p4),
      .found_exact_p4   (found_exact_p4),
      .busy_p4          (busy_p4),
      .tail_p4          (tail_p4),
      .merge_hit_p4     (merge_hit_p4),
      .merge_mshr_p4    (merge_mshr_p4),
      .snooper_hit_p4   (snooper_hit_p4),
      .snooper_p4       (snooper_p4),
      .vic_hit_p4       (vic_hit_p4),
      .vfix_p4          (vfix_p4),
      .vic_hit_idx_p4   (vic_hit_idx_p4),
      .vway_p4          (vway_p4),
      .vfound_p4        (vfound_p4),
      .vvalid_p4        (vvalid_p4),
      .vline_p4         (vline_p4),
      .vdir_p4          (vdir_p4),
      .vholders_p4      (vholders_p4)
  );

  // P3 AND P4 STAGE REGISTERS, AXI READ LAUNCH
  cl2_pipe_lookup #(
      .BANKS      (BANKS),
      .SETS       (SETS),
      .HAS_ATOMICS(HAS_ATOMICS)
  ) u_lookup (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_bank_id      (cfg_bank_id),
      .init_done        (init_done_q),
      .v_p2             (v_p2),
      .mnt_p2           (mnt_p2),
      .req_p2           (req_p2),
      .fix_p2           (fix_p2),
      .new_p2           (new_p2),
      .send_p2          (send_p2),
      .inst_p2          (inst_p2),
      .srsp_p2          (srsp_p2),
      .mayw_p2          (mayw_p2),
      .lbhit_p2         (lbhit_p2),
      .mshr_p2          (mshr_p2),
      .line_p2          (line_p2),
      .crit_p2          (crit_p2),
      .opcode_p2        (opcode_p2),
      .src_p2           (src_p2),
      .txn_p2           (txn_p2),
      .trk_p2           (trk_p2),
      .way_p2           (way_p2),
      .lbsel_p2         (lbsel_p2),
      .ferr_p2          (ferr_p2),
      .fdec_p2          (fdec_p2),
      .dfin_p2          (dfin_p2),
      .vsrc_p2          (vsrc_p2),
      .vidx_p2          (vidx_p2),
      .sop_p2           (sop_p2),
      .stag_p2          (stag_p2),
      .aun_p2           (aun_p2),
      .amis_p2          (amis_p2),
      .nwr_p2           (nwr_p2),
      .rmwi_p2          (rmwi_p2),
      .mntq_p2          (mntq_p2),
      .mop_p2           (mop_p2),
      .mway_p2          (mway_p2),
      .trow_ins_p3      (trow_ins_p3),
      .hit_p3           (hit_p3),
      .line_match_any_p3(line_match_any_p3),
      .vic_match_any_p3 (vic_match_any_p3),
      .hold_set_p3      (hold_set_p3),
      .mshr_ar_done     (mshr_ar_done),
      .mshr_ar_free     (mshr_ar_free),
      .ctl_mask_write   (ctl_mask_write),
      .v_p3             (v_p3),
      .mnt_p3           (mnt_p3),
      .req_p3           (req_p3),
      .send_p3          (send_p3),
      .inst_p3          (inst_p3),
      .srsp_p3          (srsp_p3),
      .mayw_p3          (mayw_p3),
      .lbhit_p3         (lbhit_p3),
      .mshr_p3          (mshr_p3),
      .line_p3          (line_p3),
      .crit_p3          (crit_p3),
      .core_p3          (core_p3),
      .way_p3           (way_p3),
      .lbsel_p3         (lbsel_p3),
      .ferr_p3          (ferr_p3),
      .vidx_p3          (vidx_p3),
      .sop_p3           (sop_p3),
      .stag_p3          (stag_p3),
      .nwr_p3           (nwr_p3),
      .set_eq_p3        (set_eq_p3),
      .way_op_p3        (way_op_p3),
      .first_way_p3     (first_way_p3),
      .cmp_line_p3      (cmp_line_p3),
      .amo_refused_p3   (amo_refused_p3),
      .ar_p3            (pipe_p3_ar),
      .v_p4             (v_p4),
      .mnt_p4           (mnt_p4),
      .req_p4           (req_p4),
      .fix_p4           (fix_p4),
      .new_p4           (new_p4),
      .send_p4          (send_p4),
      .inst_p4          (inst_p4),
      .srsp_p4          (srsp_p4),
      .lbhit_p4         (lbhit_p4),
      .mshr_p4          (mshr_p4),
      .line_p4          (line_p4),
      .crit_p4          (crit_p4),
      .opcode_p4        (opcode_p4),
      .src_p4           (src_p4),
      .txn_p4           (txn_p4),
      .trk_p4           (trk_p4),
      .way_p4           (way_p4),
      .lbsel_p4         (lbsel_p4),
      .ferr_p4          (ferr_p4),
      .fdec_p4          (fdec_p4),
      .dfin_p4          (dfin_p4),
      .vsrc_p4          (vsrc_p4),
      .vidx_p4          (vidx_p4),
      .sop_p4           (sop_p4),
      .stag_p4          (stag_p4),
      .aun_p4           (aun_p4),
      .amis_p4          (amis_p4),
      .nwr_p4           (nwr_p4),
      .rmwi_p4          (rmwi_p4),
      .mntq_p4          (mntq_p4),
      .mop_p4           (mop_p4),
      .in_p4            (in_p4),
      .io_p4            (io_p4),
      .pf_p4            (pf_p4),
      .core_src_p4      (core_src_p4),
      .part_p4          (part_p4),
      .ar_p4            (ar_p4),
      .mask_write_p4    (mask_write_p4)
  );

  assign pipe_p3_ar_mshr = mshr_p3;
  assign pipe_p3_ar_line = line_p3;
  assign pipe_p3_ar_half = crit_p3;

  // LINES WAITING FOR A DIRECTORY REPAIR
  cl2_pipe_repair #(
      .BANKS(BANKS),
      .SETS (SETS)
  ) u_repair (
      .clk                (clk),
      .rsp_watch_v        (rsp_watch_v),
      .rsp_watch_line_flat(rsp_watch_line_flat),
      .fix_pend_v         (fix_pend_v),
      .fix_line_flat      (fix_line_flat),
      .v_p0               (v_p0),
      .fix_p0             (fix_p0),
      .line_p0            (line_p0),
      .v_p1               (v_p1),
      .fix_p1             (fix_p1),
      .line_p1            (line_p1),
      .v_p2               (v_p2),
      .fix_p2             (fix_p2),
      .line_p2            (line_p2),
      .cmp_line_p3        (cmp_line_p3),
      .set_p3             (set_p3),
      .set_eq_p3          (set_eq_p3),
      .line_p4            (line_p4),
      .watch_p4           (pipe_p4_rspd_watch),
      .hold_set_p3        (hold_set_p3),
      .hold_line_p4       (hold_line_p4),
      .hold_set_p4        (hold_set_p4)
  );

  // EARLY READ AND DATA ARRAY COMMAND
  wire srp_write_p3;
  wire early_go_p2;
  wire lb_early_p2;
  /* verilator lint_off UNUSEDSIGNAL */
  wire cmd_read_p3;  // observed by the bound checkers
  /* verilator lint_on UNUSEDSIGNAL */
  wire early_p4;
  wire [CL2_WAY_W-1:0] early_way_p4;

  cl2_bank_dcmd #(
      .BANKS(BANKS),
      .SETS (SETS)
  ) u_dcmd (
      .clk(clk),
      .rst_n(rst_n),
      .v_p2(v_p2),
      .req_p2(req_p2),
      .lbhit_p2(lbhit_p2),
      .opcode_p2(opcode_p2),
      .io_write_p2(io_write_p2),
      .src_p2(src_p2),
      .line_p2(line_p2),
      .set_p2(set_p2),
      .trow_p2(trow_p2),
      .mru_p2(mru_p2),
      .v_p3(v_p3),
      .req_p3(req_p3),
      .send_p3(send_p3),
      .mayw_p3(mayw_p3),
      .mnt_p3(mnt_p3),
      .inst_p3(inst_p3),
      .lbhit_p3(lbhit_p3),
      .ferr_p3(ferr_p3),
      .nwr_p3(nwr_p3),
      .amo_refused_p3(amo_refused_p3),
      .set_p3(set_p3),
      .way_p3(way_p3),
      .hit_p3(hit_p3),
      .hit_vec_p3(hit_vec_p3),
      .hit_way_p3(hit_way_p3),
      .vvalid_p3(vvalid_p3),
      .vway_p3(vway_p3),
      .srp_write_p3(srp_write_p3),
      .v_p4(v_p4),
      .req_p4(req_p4),
      .send_p4(send_p4),
      .rsp_early_ok(rsp_early_ok),
      .early_go_p2(early_go_p2),
      .lb_early_p2(lb_early_p2),
      .cmd_read_p3(cmd_read_p3),
      .early_p4(early_p4),
      .early_way_p4(early_way_p4),
      .pipe_dcmd_valid(pipe_dcmd_valid),
      .pipe_dcmd_write(pipe_dcmd_write),
      .pipe_dcmd_set(pipe_dcmd_set),
      .pipe_dcmd_way(pipe_dcmd_way)
  );

  // P4 REQUEST DECISION
  wire dec_amo;
  wire dec_rmw_miss;
  wire dec_drop;
  wire [CL2_STATUS_W-1:0] dec_amo_status;
  wire dec_rmw;
  wire dec_join;
  wire dec_chain;
  wire dec_wait_victim;
  wire dec_wait_take;
  wire dec_wait_way;
  wire dec_replay;
  wire dec_grant;
  wire dec_data;
  wire dec_upgrade;
  wire dec_snoop;
  wire dec_alloc;
  wire dec_noway;
  wire dec_take;
  wire dec_ar_defer;
  wire dec_early_use;
  wire dec_shared;
  wire dec_release;
  wire [CL2_DIR_W-1:0] dec_grant_dir;
  wire [CL2_NCORE-1:0] dec_snp_targets;
  wire [CL2_SNP_OP_W-1:0] dec_snp_opcode;

  cl2_bank_decide #(
      .HAS_ATOMICS(HAS_ATOMICS)
  ) u_decide (
      .req_v_p4        (v_p4 && req_p4),
      .req_new_p4      (new_p4),
      .req_opcode_p4   (opcode_p4),
      .req_src_p4      (src_p4),
      .req_early_p4    (early_p4),
      .req_early_way_p4(early_way_p4),
      .req_ar_p4       (ar_p4),
      .req_lbhit_p4    (lbhit_p4),
      .req_io_p4       (io_p4),
      .req_pf_p4       (pf_p4),
      .req_unsupp_p4   (aun_p4),
      .req_misalign_p4 (amis_p4),
      .req_hold_p4     (hold_line_p4),
      .req_hold_miss_p4(hold_set_p4),
      .hit_p4          (hit_p4),
      .hit_way_p4      (hit_way_p4),
      .hdir_p4         (hdir_p4),
      .pins_p4         (pins_p4),
      .busy_p4         (busy_p4),
      .tail_join_ok_p4 (mshr_join_ok[tail_p4]),
      .reader_wait_p4  (mshr_reader_wait[mshr_p4]),
      .vic_hit_p4      (vic_hit_p4),
      .vfix_p4         (vfix_p4),
      .vic_takeable_p4 (vic_takeable[vic_hit_idx_p4]),
      .vic_any_free    (vic_any_free),
      .vfound_p4       (vfound_p4),
      .found_exact_p4  (found_exact_p4),
      .vvalid_p4       (vvalid_p4),
      .wake_now_p4     (vic_retire || ctl_mask_write || mask_write_p4),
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

  // LINE BUFFERS, CAPTURES AND VICTIM READS
  wire cap_p4;
  wire early_use_p4;
  wire lbb_busy_p3;
  wire lb_uncorr_hit_p4;
  wire srp_lbb_we_p4;
  wire [CL2_MSHR_W-1:0] srp_lbb_idx_p4;

  cl2_bank_lbuf u_lbuf (
      .clk(clk),
      .rst_n(rst_n),
      .v_p1(v_p1),
      .inst_p1(inst_p1),
      .lbsel_p1(lbsel_p1),
      .mshr_p1(mshr_p1),
      .v_p2(v_p2),
      .inst_p2(inst_p2),
      .lbsel_p2(lbsel_p2),
      .mshr_p2(mshr_p2),
      .line_p3(line_p3),
      .lbsel_p3(lbsel_p3),
      .v_p4(v_p4),
      .req_p4(req_p4),
      .in_p4(in_p4),
      .vsrc_p4(vsrc_p4),
      .lbsel_p4(lbsel_p4),
      .mshr_p4(mshr_p4),
      .line_p4(line_p4),
      .cap_p4(cap_p4),
      .early_p4(early_p4),
      .early_way_p4(early_way_p4),
      .hit_way_p4(hit_way_p4),
      .vic_read_p4(dec_evict || mnt_vic),
      .vic_free_idx(vic_free_idx),
      .lba_rdata(lba_rdata),
      .lbb_rdata(lbb_rdata),
      .wb_p4_data(wb_p4_data),
      .vic_take_data(vic_take_data),
      .dat_rd_line(dat_rd_line),
      .dat_rd_corrected(dat_rd_corrected),
      .dat_rd_uncorrectable(dat_rd_uncorrectable),
      .dat_rd_syndrome(dat_rd_syndrome),
      .srp_lbb_we_p4(srp_lbb_we_p4),
      .srp_lbb_idx_p4(srp_lbb_idx_p4),
      .lbb_busy_p3(lbb_busy_p3),
      .lb_uncorr_p4(lb_uncorr_hit_p4),
      .pipe_lb_re(pipe_lb_re),
      .pipe_lb_rsel(pipe_lb_rsel),
      .pipe_lb_raddr(pipe_lb_raddr),
      .pipe_lbb_we(pipe_lbb_we),
      .pipe_lbb_waddr(pipe_lbb_waddr),
      .pipe_lbb_wdata(pipe_lbb_wdata),
      .pipe_dat_wdata(pipe_dat_wdata),
      .pipe_cap_ecc_v(pipe_cap_ecc_v),
      .pipe_cap_ecc_uncorr(pipe_cap_ecc_uncorr),
      .pipe_cap_ecc_syndrome(pipe_cap_ecc_syndrome),
      .pipe_cap_ecc_line(pipe_cap_ecc_line),
      .pipe_vic_rd_v(pipe_vic_rd_v),
      .pipe_vic_rd_idx(pipe_vic_rd_idx)
  );

  // P4 MAINTENANCE DECISION
  wire first_way_p4;
  wire mnt_abort_p4;
  wire [CL2_VICTIM_W-1:0] vset_idx_p4;

  cl2_bank_mnt #(
      .BANKS(BANKS),
      .SETS (SETS)
  ) u_mnt (
      .clk             (clk),
      .v_p3            (v_p3),
      .set_p3          (set_p3),
      .first_way_p3    (first_way_p3),
      .way_op_p3       (way_op_p3),
      .vic_valid       (vic_valid),
      .vic_line_flat   (vic_line_flat),
      .mnt_v_p4        (mnt_p4),
      .mnt_new_p4      (new_p4),
      .mnt_op_p4       (mop_p4),
      .set_p4          (set_p4),
      .mnt_hold_p4     (hold_line_p4 || hold_set_p4),
      .hit_p4          (hit_p4),
      .hdir_p4         (hdir_p4),
      .pinned_p4       (pins_p4[hit_way_p4]),
      .busy_p4         (busy_p4),
      .vic_hit_p4      (vic_hit_p4),
      .vic_any_free    (vic_any_free),
      .wake_now_p4     (vic_retire || ctl_mask_write || mask_write_p4),
      .mnt_done        (mnt_done),
      .mnt_chain       (mnt_chain),
      .mnt_wait_victim (mnt_wait_victim),
      .mnt_wait_set    (mnt_wait_set),
      .mnt_wait_way    (mnt_wait_way),
      .mnt_replay      (mnt_replay),
      .mnt_snoop       (mnt_snoop),
      .mnt_snp_targets (mnt_snp_targets),
      .mnt_snp_opcode  (mnt_snp_opcode),
      .mnt_scrub       (mnt_scrub),
      .mnt_vic         (mnt_vic),
      .mnt_vic_dirty   (mnt_vic_dirty),
      .mnt_inval       (mnt_inval),
      .mnt_dir_we      (mnt_dir_we),
      .mnt_dir         (mnt_dir),
      .mnt_first_way_p4(first_way_p4),
      .mnt_abort_p4    (mnt_abort_p4),
      .mnt_vset_idx_p4 (vset_idx_p4)
  );

  // P4 SNOOP RESPONSE, WRITEBACK AND EVICT
  wire srp_go_p4;
  wire srp_retry_p4;
  wire srp_retry_release_p4;
  wire srp_snp_p4;
  wire srp_vsnp_p4;
  wire srp_data_p4;
  wire srp_dir_we_p4;
  wire [CL2_DIR_W-1:0] srp_dir_p4;
  wire srp_wb_vic_p4;
  wire srp_merge_p4;
  wire srp_sfwd_p4;
  wire [CL2_RSP_OP_W-1:0] srp_sfwd_opcode_p4;
  wire srp_wback_p4;
  wire srp_wback_hold_p4;
  wire [CL2_TXN_W-1:0] srp_wback_txn_p4;
  wire srp_proto_err_p4;
  wire [CL2_MSHR_W-1:0] sidx_p4 = stag_p4[CL2_MSHR_W-1:0];
  wire [CL2_CORE_W-1:0] core_p2 = src_p2[CL2_CORE_W-1:0];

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
      .lbb_busy            (mrg_lbb_busy),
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
      .snp_core_busy       (snp_core_busy),
      .snp_busy_line_flat  (snp_busy_line_flat),
      .snp_last_p3         (snp_last_p3),
      .req_opcode_p3       (mshr_sfwd_opcode),
      .mshr_sfwd_ok        (mshr_sfwd_ok),
      .req_core_p3         (mshr_src_flat[stag_p3[CL2_MSHR_W-1:0]*CL2_SRC_W+:CL2_CORE_W]),
      .srp_write_p3        (srp_write_p3),
      .srp_sfwd_p3         (pipe_p3_sfwd),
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
      .srp_wback_held      (pipe_wback_held),
      .srp_proto_err_p4    (srp_proto_err_p4)
  );

  // SNOOPING HITS AND SNOOP DATA FORWARDING
  assign pipe_p4_lbhit = cap_p4;
  assign pipe_p4_sfwd = srp_sfwd_p4;
  assign pipe_p4_sfwd_idx = sidx_p4;
  assign pipe_p3_sfwd_idx = stag_p3[CL2_MSHR_W-1:0];
  assign pipe_p2_snp_idx = stag_p2;
  assign pipe_p2_core = core_p2;
  assign pipe_p3_snp_idx = stag_p3;
  assign pipe_p3_core = core_p3;
  assign pipe_p4_sfwd_opcode = srp_sfwd_opcode_p4;

  // TAG, DIRECTORY AND HINT WRITE DATA
  wire [CL2_WAY_W-1:0] touch_way_p4;
  wire [CL2_PLRU_W-1:0] plru_touched_p4;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CL2_WAY_W-1:0] plru_victim_unused;  // the victim walk runs at P3
  wire plru_found_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  cl2_pipe_write #(
      .BANKS(BANKS),
      .SETS (SETS)
  ) u_write (
      .v_p4            (v_p4),
      .in_p4           (in_p4),
      .fix_p4          (fix_p4),
      .mntq_p4         (mntq_p4),
      .ferr_p4         (ferr_p4),
      .lbhit_p4        (lbhit_p4),
      .line_p4         (line_p4),
      .way_p4          (way_p4),
      .src_p4          (src_p4),
      .dfin_p4         (dfin_p4),
      .set_eq_p3       (set_eq_p3),
      .hit_p4          (hit_p4),
      .hit_way_p4      (hit_way_p4),
      .hdir_p4         (hdir_p4),
      .drow_p4         (drow_p4),
      .lb_uncorr_hit_p4(lb_uncorr_hit_p4),
      .dec_grant       (dec_grant),
      .dec_grant_dir   (dec_grant_dir),
      .mnt_inval       (mnt_inval),
      .mnt_dir_we      (mnt_dir_we),
      .mnt_dir         (mnt_dir),
      .srp_go_p4       (srp_go_p4),
      .srp_dir_we_p4   (srp_dir_we_p4),
      .srp_dir_p4      (srp_dir_p4),
      .srp_sfwd_p4     (srp_sfwd_p4),
      .plru_touched_p4 (plru_touched_p4),
      .clear_p3        (clear_p3),
      .touch_way_p4    (touch_way_p4),
      .tag_we_p4       (tag_we_p4),
      .tag_way_p4      (tag_wway_p4),
      .tag_entry_p4    (tag_wentry_p4),
      .tag_ins_entry_p4(tag_went_p4),
      .dir_we_p4       (dir_we_p4),
      .dir_wrow_p4     (dir_wrow_p4),
      .hint_we_p4      (hint_we_p4),
      .hint_early_we_p4(hint_early_we_p4),
      .hint_wrow_p4    (hint_wrow_p4)
  );

  cl2_plru u_plru_touch (
      .plru_bits     (prow_p4),
      .plru_allowed  ({CL2_WAYS{1'b1}}),
      .plru_invalid  ({CL2_WAYS{1'b0}}),
      .plru_touch_way(touch_way_p4),
      .plru_victim   (plru_victim_unused),
      .plru_found    (plru_found_unused),
      .plru_updated  (plru_touched_p4)
  );

  // OUTCOMES TO THE MSHR FILE, TRACKER, SNOOP ENGINE AND VICTIM BUFFER
  cl2_pipe_outcome u_outcome (
      .v_p4                 (v_p4),
      .req_p4               (req_p4),
      .new_p4               (new_p4),
      .send_p4              (send_p4),
      .inst_p4              (inst_p4),
      .mnt_p4               (mnt_p4),
      .in_p4                (in_p4),
      .vsrc_p4              (vsrc_p4),
      .mshr_p4              (mshr_p4),
      .stag_p4              (stag_p4[CL2_MSHR_W-1:0]),
      .src_p4               (src_p4),
      .opcode_p4            (opcode_p4),
      .sop_p4               (sop_p4),
      .line_p4              (line_p4),
      .hdir_p4              (hdir_p4),
      .hit_way_p4           (hit_way_p4),
      .vway_p4              (vway_p4),
      .vline_p4             (vline_p4),
      .vdirty_p4            (vdir_p4[CL2_DIR_DIRTY]),
      .vholders_p4          (vholders_p4),
      .vic_hit_idx_p4       (vic_hit_idx_p4),
      .vic_free_idx         (vic_free_idx),
      .vset_idx_p4          (vset_idx_p4),
      .dec_amo              (dec_amo),
      .dec_drop             (dec_drop),
      .dec_grant            (dec_grant),
      .dec_join             (dec_join),
      .dec_chain            (dec_chain),
      .dec_wait_victim      (dec_wait_victim),
      .dec_wait_take        (dec_wait_take),
      .dec_wait_way         (dec_wait_way),
      .dec_replay           (dec_replay),
      .dec_snoop            (dec_snoop),
      .dec_alloc            (dec_alloc),
      .dec_rmw              (dec_rmw),
      .dec_noway            (dec_noway),
      .dec_take             (dec_take),
      .dec_evict            (dec_evict),
      .dec_snp_targets      (dec_snp_targets),
      .dec_snp_opcode       (dec_snp_opcode),
      .mnt_done             (mnt_done),
      .mnt_chain            (mnt_chain),
      .mnt_wait_victim      (mnt_wait_victim),
      .mnt_wait_set         (mnt_wait_set),
      .mnt_wait_way         (mnt_wait_way),
      .mnt_replay           (mnt_replay),
      .mnt_snoop            (mnt_snoop),
      .mnt_snp_targets      (mnt_snp_targets),
      .mnt_snp_opcode       (mnt_snp_opcode),
      .mnt_scrub            (mnt_scrub),
      .mnt_vic              (mnt_vic),
      .mnt_vic_dirty        (mnt_vic_dirty),
      .srp_sfwd_p4          (srp_sfwd_p4),
      .srp_vsnp_p4          (srp_vsnp_p4),
      .srp_wb_vic_p4        (srp_wb_vic_p4),
      .pipe_p4_mshr_v       (pipe_p4_mshr_v),
      .pipe_p4_mshr         (pipe_p4_mshr),
      .pipe_p4_retire       (pipe_p4_retire),
      .pipe_p4_wait_mshr    (pipe_p4_wait_mshr),
      .pipe_p4_wait_victim  (pipe_p4_wait_victim),
      .pipe_p4_victim       (pipe_p4_victim),
      .pipe_p4_wait_way     (pipe_p4_wait_way),
      .pipe_p4_replay       (pipe_p4_replay),
      .pipe_p4_pin          (pipe_p4_pin),
      .pipe_p4_miss         (pipe_p4_miss),
      .pipe_p4_way          (pipe_p4_way),
      .pipe_p4_dir_final    (pipe_p4_dir_final),
      .pipe_p4_wait_take    (pipe_p4_wait_take),
      .pipe_p4_sent         (pipe_p4_sent),
      .pipe_p4_merge_data   (pipe_p4_merge_data),
      .pipe_p4_trk_act      (pipe_p4_trk_act),
      .pipe_p4_trk_free     (pipe_p4_trk_free),
      .pipe_p4_snp_new      (pipe_p4_snp_new),
      .pipe_p4_snp_idx      (pipe_p4_snp_idx),
      .pipe_p4_snp_targets  (pipe_p4_snp_targets),
      .pipe_p4_snp_opcode   (pipe_p4_snp_opcode),
      .pipe_p4_snp_line     (pipe_p4_snp_line),
      .pipe_p4_vic_alloc    (pipe_p4_vic_alloc),
      .pipe_p4_vic_line     (pipe_p4_vic_line),
      .pipe_p4_vic_holders  (pipe_p4_vic_holders),
      .pipe_p4_vic_dirty    (pipe_p4_vic_dirty),
      .pipe_p4_vic_upd      (pipe_p4_vic_upd),
      .pipe_p4_vic_upd_idx  (pipe_p4_vic_upd_idx),
      .pipe_p4_vic_drop     (pipe_p4_vic_drop)
  );

  assign pipe_p4_new = new_p4;
  assign pipe_p4_pred = tail_p4;
  assign pipe_p4_ar_defer = dec_ar_defer;
  assign pipe_p4_take = dec_take;
  assign pipe_p4_installed = in_p4;
  assign pipe_p4_merge = srp_merge_p4;
  assign pipe_p4_merge_mshr = merge_mshr_p4;
  assign pipe_p4_core = core_p4;
  assign pipe_p4_join = dec_join;
  assign pipe_p4_join_mshr = tail_p4;

  assign pipe_p4_srsp_done = srp_go_p4;
  assign pipe_p4_srsp_retry = srp_retry_p4;
  assign pipe_p3_slot = core_p3;
  assign pipe_p4_slot = core_p4;

  assign pipe_p4_trk_idx = trk_p4;
  assign pipe_p4_line = line_p4;
  assign pipe_p4_trk_core = core_p4;

  assign pipe_p4_snp_close = srp_snp_p4;
  assign pipe_p4_snp_close_idx = stag_p4;
  assign pipe_p4_snp_finish = srp_sfwd_p4;

  assign pipe_p4_vic_idx = vic_free_idx;
  assign pipe_p4_vic_upd_data = srp_data_p4;
  assign pipe_p4_vic_claim = dec_take;
  assign pipe_p4_vic_claim_idx = vic_hit_idx_p4;
  assign pipe_p4_vic_drop_idx = vidx_p4;
  assign pipe_p3_take_idx = vidx_p3;

  // OUTCOMES TO THE RESPONSE UNIT, MERGE PATH AND EVENTS
  cl2_pipe_respond u_respond (
      .cfg_bank_id         (cfg_bank_id),
      .early_go_p2         (early_go_p2),
      .lb_early_p2         (lb_early_p2),
      .v_p4                (v_p4),
      .req_p4              (req_p4),
      .send_p4             (send_p4),
      .new_p4              (new_p4),
      .in_p4               (in_p4),
      .srsp_p4             (srsp_p4),
      .mnt_p4              (mnt_p4),
      .lbhit_p4            (lbhit_p4),
      .line_p4             (line_p4),
      .src_p4              (src_p4),
      .opcode_p4           (opcode_p4),
      .trk_p4              (trk_p4),
      .ferr_p4             (ferr_p4),
      .fdec_p4             (fdec_p4),
      .owner_v_p4          (dfin_p4[CL2_DIR_OWNER_V]),
      .nwr_p4              (nwr_p4),
      .rmwi_p4             (rmwi_p4),
      .mop_p4              (mop_p4),
      .early_p4            (early_p4),
      .lb_uncorr_hit_p4    (lb_uncorr_hit_p4),
      .vvalid_p4           (vvalid_p4),
      .dec_data            (dec_data),
      .dec_early_use       (dec_early_use),
      .dec_snoop           (dec_snoop),
      .dec_upgrade         (dec_upgrade),
      .dec_amo             (dec_amo),
      .dec_amo_status      (dec_amo_status),
      .dec_shared          (dec_shared),
      .dec_rmw             (dec_rmw),
      .dec_rmw_miss        (dec_rmw_miss),
      .dec_alloc           (dec_alloc),
      .mnt_done            (mnt_done),
      .mnt_scrub           (mnt_scrub),
      .first_way_p4        (first_way_p4),
      .mnt_abort_p4        (mnt_abort_p4),
      .srp_wback_p4        (srp_wback_p4),
      .srp_retry_p4        (srp_retry_p4),
      .srp_retry_release_p4(srp_retry_release_p4),
      .srp_wback_hold_p4   (srp_wback_hold_p4),
      .srp_proto_err_p4    (srp_proto_err_p4),
      .early_resv_p2       (pipe_p2_early_resv),
      .cap_p4              (cap_p4),
      .early_use_p4        (early_use_p4),
      .pipe_p4_rspd        (pipe_p4_rspd),
      .pipe_p4_rspd_watch  (pipe_p4_rspd_watch),
      .pipe_p4_rspd_lb     (pipe_p4_rspd_lb),
      .pipe_p4_rspd_err    (pipe_p4_rspd_err),
      .pipe_p4_rspd_dec    (pipe_p4_rspd_dec),
      .pipe_p4_rspd_ecc    (pipe_p4_rspd_ecc),
      .pipe_p4_rsp_opcode  (pipe_p4_rsp_opcode),
      .pipe_p4_rsp_ctag    (pipe_p4_rsp_ctag),
      .pipe_p4_rspc        (pipe_p4_rspc),
      .pipe_p4_rspc_status (pipe_p4_rspc_status),
      .pipe_p4_return_wback(pipe_p4_return_wback),
      .pipe_waypred_miss   (pipe_waypred_miss),
      .pipe_proto_err      (pipe_proto_err),
      .pipe_proto_err_line (pipe_proto_err_line),
      .pipe_p4_lookup      (pipe_p4_lookup),
      .pipe_pf_issue       (pipe_pf_issue),
      .pipe_p4_rmw         (pipe_p4_rmw),
      .pipe_p4_rmw_kind    (pipe_p4_rmw_kind),
      .pipe_p4_rmw_nodata  (pipe_p4_rmw_nodata),
      .pipe_p4_amo_resv    (pipe_p4_amo_resv),
      .pipe_p4_relink      (pipe_p4_relink),
      .pipe_p4_nolink      (pipe_p4_nolink),
      .pipe_p4_mnt_done    (pipe_p4_mnt_done)
  );

  assign pipe_p4_rspd_early   = early_use_p4;
  assign pipe_p4_rspd_lbsel   = lbsel_p4;
  assign pipe_p4_rsp_txn      = srp_wback_txn_p4;
  assign pipe_p4_rsp_dest     = src_p4;
  assign pipe_p4_rsp_crit     = crit_p4;
  assign pipe_p4_release_slot = dec_release;
  assign pipe_p4_release_dest = src_p4;
  assign pipe_waypred_hit     = dec_early_use;
  assign pipe_p4_lookup_hit   = hit_p4;
  assign pipe_p4_src          = src_p4;
  assign pipe_p4_rmw_full     = dec_rmw_miss;
  assign pipe_p4_mnt_vic      = mnt_vic;
  assign pipe_p4_evict        = dec_evict;

  // PREFETCH FIRST DEMAND HIT
  cl2_bank_pfuse #(
      .SETS(SETS)
  ) u_pfuse (
      .clk             (clk),
      .rst_n           (rst_n),
      .pfu_read_p2     (v_p2),
      .pfu_set_p2      (set_p2),
      .pfu_set_p3      (set_p3),
      .pfu_set_p4      (set_p4),
      .pfu_install     (in_p4 && !ferr_p4),
      .pfu_inst_way    (way_p4),
      .pfu_inst_pf     (src_p4 == CL2_SRC_PF),
      .pfu_hit         (v_p4 && req_p4 && core_src_p4 && hit_p4),
      .pfu_hit_way     (hit_way_p4),
      .pfu_useful      (pipe_pf_useful),
      .pfu_first_hit_p4(pipe_pf_first_hit)
  );

endmodule
