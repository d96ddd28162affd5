// One L2 bank: pipeline, MSHRs, snoops, victims, writeback slots and data array.
module cl2_bank #(
    parameter integer BANKS = 4,
    parameter integer SETS = 512,
    parameter integer HAS_ECC = 1,
    parameter integer HAS_ATOMICS = 1,
    parameter integer MSHRS = 32  // entries, at most CL2_MSHRS
) (
    input wire clk,
    input wire rst_n,
    input wire [1:0] cfg_bank_id,  // tie-off, the bank number

    // REQUEST
    output wire         bank_req_open,
    output wire [  9:0] bank_src_ok,
    input  wire         xbar_req_valid,
    input  wire [  3:0] xbar_req_src,
    input  wire [  2:0] xbar_req_opcode,    // CL2_BOP_*
    input  wire [ 43:0] xbar_req_addr,
    input  wire [  5:0] xbar_req_txn,
    input  wire [  3:0] xbar_req_amo_op,
    input  wire         xbar_req_amo_size,
    input  wire [ 63:0] xbar_req_amo_data,
    input  wire [511:0] xbar_req_wdata,     // I/O write line
    input  wire [ 63:0] xbar_req_wstrb,

    // RESPONSE DATA PORT
    output wire         bank_rspd_valid,
    output wire [  3:0] bank_rspd_dest,
    output wire [  2:0] bank_rspd_opcode,
    output wire [  1:0] bank_rspd_status,
    output wire [  5:0] bank_rspd_txn,
    output wire [  6:0] bank_rspd_ctag,
    output wire         bank_rspd_half,
    output wire         bank_rspd_last,
    output wire [255:0] bank_rspd_data,

    // RESPONSE CONTROL PORT
    output wire       bank_rspc_valid,
    output wire [3:0] bank_rspc_dest,
    output wire [2:0] bank_rspc_opcode,
    output wire [1:0] bank_rspc_status,
    output wire [5:0] bank_rspc_txn,
    output wire [6:0] bank_rspc_ctag,
    input  wire [9:0] xbar_rsp_free,
    input  wire [7:0] xbar_wback_free,

    // SNOOP OUT
    output wire        bank_snp_valid,
    output wire [ 2:0] bank_snp_core,
    output wire [ 0:0] bank_snp_opcode,
    output wire [37:0] bank_snp_addr,
    output wire [ 7:0] bank_snp_stag,
    input  wire [ 7:0] xbar_snp_ready,

    // SNOOP RESPONSE, WRITEBACK AND EVICT IN
    output wire [  7:0] bank_srsp_ready,
    input  wire         xbar_srsp_valid,
    input  wire [  2:0] xbar_srsp_core,
    input  wire [  2:0] xbar_srsp_opcode,
    input  wire [ 37:0] xbar_srsp_addr,
    input  wire [  7:0] xbar_srsp_stag,
    input  wire [  5:0] xbar_srsp_txn,
    input  wire         xbar_srsp_last,
    input  wire [255:0] xbar_srsp_data,

    // COMPACK IN
    input wire [   7:0] xbar_ack_valid,
    input wire [8*5-1:0] xbar_ack_tracker,

    // AXI MASTER
    output wire         bank_ar_valid,
    output wire [ 37:0] bank_ar_line,
    output wire         bank_ar_half,
    output wire [  4:0] bank_ar_mshr,
    input  wire         axm_ar_ready,
    input  wire         axm_r_valid,
    input  wire [  4:0] axm_r_mshr,
    input  wire         axm_r_half,
    input  wire         axm_r_last,
    input  wire         axm_r_err,
    input  wire         axm_r_dec,      // with axm_r_err, RRESP was DECERR
    input  wire [255:0] axm_r_data,
    output wire         bank_aw_valid,
    output wire [ 37:0] bank_aw_line,
    input  wire         axm_aw_ready,
    output wire         bank_w_valid,
    output wire [255:0] bank_w_data,
    output wire         bank_w_last,
    input  wire         axm_w_ready,

    // REGISTER BLOCK
    input  wire [9*16-1:0] ctl_part_mask,
    input  wire            ctl_mask_write,
    input  wire [    23:0] ctl_scrub_interval,
    output wire            bank_init_done,
    output wire [     3:0] bank_err_valid,      // ports: data array, fill, protocol, victim RAM
    output wire [ 4*3-1:0] bank_err_type,
    output wire [4*38-1:0] bank_err_line,
    output wire [ 4*8-1:0] bank_err_syndrome,
    output wire            bank_scrub_pass,
    output wire [    12:0] bank_perf_event,     // CL2_PEV_*

    // MAINTENANCE PORT
    input  wire                    mnt_req_valid,
    input  wire [             2:0] mnt_req_op,
    input  wire [            37:0] mnt_req_line,
    input  wire [$clog2(SETS)-1:0] mnt_req_set,
    input  wire [             3:0] mnt_req_way,
    output wire                    bank_mnt_take,
    output wire                    bank_mnt_done,
    output wire [             1:0] bank_mnt_status,

    // PREFETCHER
    output wire        bank_miss_valid,
    output wire [ 2:0] bank_miss_core,
    output wire [37:0] bank_miss_line,
    output wire [ 5:0] bank_mshr_used
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  /* verilator lint_off UNUSEDSIGNAL */  // the bank hash ignores bank bits above the bank count
  /* verilator lint_off VARHIDDEN */  // the same functions in the units, seen when inlined
  `include "cl2_defs.vh"
  `include "cl2_geom.vh"
  /* verilator lint_on VARHIDDEN */
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  // CONFIGURATION INPUTS
  wire [CL2_BANK_ID_W-1:0] bank_id_q;
  wire [9*16-1:0] part_mask_q;
  wire mask_write_q;
  wire [23:0] scrub_interval_q;

  cl2_bank_config u_config (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_bank_id       (cfg_bank_id),
      .ctl_part_mask     (ctl_part_mask),
      .ctl_mask_write    (ctl_mask_write),
      .ctl_scrub_interval(ctl_scrub_interval),
      .bank_id_q         (bank_id_q),
      .part_mask_q       (part_mask_q),
      .mask_write_q      (mask_write_q),
      .scrub_interval_q  (scrub_interval_q)
  );

  // PIPELINE TO TABLES
  wire init_done;
  wire pipe_p0_drop;
  wire pipe_p0_alloc;
  wire [CL2_MSHR_W-1:0] pipe_p0_alloc_mshr;
  wire pipe_p0_alloc_trk;
  wire [CL2_TRACKER_W-1:0] pipe_p0_alloc_trk_idx;
  wire [CL2_LA_W-1:0] pipe_p0_line;
  wire pipe_p0_crit;
  wire [CL2_REQ_OP_W-1:0] pipe_p0_opcode;
  wire [CL2_SRC_W-1:0] pipe_p0_src;
  wire [CL2_TXN_W-1:0] pipe_p0_txn;
  wire pipe_p2_early_resv;
  wire pipe_p3_ar;
  wire [CL2_MSHR_W-1:0] pipe_p3_ar_mshr;
  wire [CL2_LA_W-1:0] pipe_p3_ar_line;
  wire pipe_p3_ar_half;
  wire pipe_p4_mshr_v;
  wire [CL2_MSHR_W-1:0] pipe_p4_mshr;
  wire pipe_p4_new;
  wire pipe_p4_retire;
  wire pipe_p4_wait_mshr;
  wire [CL2_MSHR_W-1:0] pipe_p4_pred;
  wire pipe_p4_wait_victim;
  wire [CL2_VICTIM_W-1:0] pipe_p4_victim;
  wire pipe_p4_wait_way;
  wire pipe_p4_replay;
  wire pipe_p4_pin;
  wire pipe_p4_miss;
  wire [CL2_WAY_W-1:0] pipe_p4_way;
  wire [CL2_DIR_W-1:0] pipe_p4_dir_final;
  wire pipe_p4_ar_defer;
  wire pipe_p4_installed;
  wire pipe_p4_sent;
  wire pipe_p4_merge;
  wire [CL2_MSHR_W-1:0] pipe_p4_merge_mshr;
  wire pipe_p4_merge_data;
  wire [CL2_CORE_W-1:0] pipe_p4_core;
  wire pipe_p4_join;
  wire [CL2_MSHR_W-1:0] pipe_p4_join_mshr;
  wire [CL2_MSHRS-1:0] mshr_join_ok;
  wire [CL2_MSHRS-1:0] mshr_reader_wait;
  wire mshr_rd_vsrc;
  wire [CL2_VICTIM_W-1:0] mshr_rd_victim;
  wire [CL2_VICTIMS-1:0] vic_takeable;
  wire [CL2_LINE_W-1:0] vic_take_data;
  wire [CL2_WORDS-1:0] vic_take_poison;
  wire pipe_p4_wait_take;
  wire pipe_p4_take;
  wire pipe_p4_vic_claim;
  wire [CL2_VICTIM_W-1:0] pipe_p4_vic_claim_idx;
  wire pipe_p4_vic_drop;
  wire [CL2_VICTIM_W-1:0] pipe_p4_vic_drop_idx;
  wire pipe_p4_srsp_done;
  wire pipe_p4_srsp_retry;
  wire [CL2_CORE_W-1:0] pipe_p3_slot;
  wire [CL2_CORE_W-1:0] pipe_p4_slot;
  wire [CL2_VICTIM_W-1:0] pipe_p3_take_idx;
  wire pipe_p4_trk_act;
  wire [CL2_TRACKER_W-1:0] pipe_p4_trk_idx;
  wire [CL2_LA_W-1:0] pipe_p4_line;
  wire [CL2_CORE_W-1:0] pipe_p4_trk_core;
  wire pipe_p4_trk_free;
  wire pipe_p4_snp_new;
  wire [CL2_STAG_IDX_W-1:0] pipe_p4_snp_idx;
  wire [CL2_NCORE-1:0] pipe_p4_snp_targets;
  wire [CL2_SNP_OP_W-1:0] pipe_p4_snp_opcode;
  wire [CL2_LA_W-1:0] pipe_p4_snp_line;
  wire pipe_p4_snp_close;
  wire [CL2_STAG_IDX_W-1:0] pipe_p4_snp_close_idx;
  wire pipe_p4_vic_alloc;
  wire [CL2_VICTIM_W-1:0] pipe_p4_vic_idx;
  wire [CL2_LA_W-1:0] pipe_p4_vic_line;
  wire [CL2_NCORE-1:0] pipe_p4_vic_holders;
  wire pipe_p4_vic_dirty;
  wire pipe_p4_vic_upd;
  wire [CL2_VICTIM_W-1:0] pipe_p4_vic_upd_idx;
  wire pipe_p4_vic_upd_data;
  wire pipe_vic_rd_v;
  wire [CL2_VICTIM_W-1:0] pipe_vic_rd_idx;
  wire pipe_p4_rspd;
  wire pipe_p4_rspd_early;
  wire pipe_p4_rspd_lb;
  wire pipe_p4_rspd_lbsel;
  wire pipe_p4_rspd_err;
  wire pipe_p4_rspd_dec;
  wire [CL2_RSP_OP_W-1:0] pipe_p4_rsp_opcode;
  wire [CL2_TXN_W-1:0] pipe_p4_rsp_txn;
  wire [CL2_CTAG_W-1:0] pipe_p4_rsp_ctag;
  wire [CL2_SRC_W-1:0] pipe_p4_rsp_dest;
  wire pipe_p4_rsp_crit;
  wire pipe_p4_rspc;
  wire [CL2_STATUS_W-1:0] pipe_p4_rspc_status;
  wire pipe_p4_release_slot;
  wire pipe_p4_return_wback;
  wire [CL2_SRC_W-1:0] pipe_p4_release_dest;
  wire [CL2_MSHRS-1:0] arb_fwd_ok_vec;
  wire [CL2_MSHRS-1:0] arb_fwd_own_vec;
  wire [CL2_MSHRS-1:0] arb_fwd_other_vec;
  wire [CL2_SRC_W-1:0] mshr_fwd_query_dest;
  wire [CL2_MSHRS*CL2_SRC_W-1:0] mshr_src_flat;
  wire [CL2_MSHRS*CL2_NSRC-1:0] mshr_src_hot;
  wire pipe_lb_re;
  wire pipe_lb_rsel;
  wire [CL2_MSHR_W:0] pipe_lb_raddr;
  wire pipe_lbb_we;
  wire [CL2_MSHR_W-1:0] pipe_lbb_waddr;
  wire [CL2_LINE_W-1:0] pipe_lbb_wdata;
  wire pipe_p4_lbhit;
  wire pipe_p4_sfwd;
  wire [CL2_MSHR_W-1:0] pipe_p4_sfwd_idx;
  wire [CL2_RSP_OP_W-1:0] pipe_p4_sfwd_opcode;
  wire pipe_p4_snp_finish;
  wire pipe_p4_rspd_ecc;
  wire pipe_cap_ecc_v;
  wire pipe_cap_ecc_uncorr;
  wire [CL2_SYNDROME_W-1:0] pipe_cap_ecc_syndrome;
  wire [CL2_LA_W-1:0] pipe_cap_ecc_line;
  wire mshr_rd_lbhit;
  wire [CL2_REQ_OP_W-1:0] mshr_sfwd_opcode;
  wire mshr_sfwd_ok;
  wire [CL2_RSP_OP_W-1:0] mshr_fwd_opcode;
  wire snp_last_p3;
  wire snp_match_p3;
  wire snp_inval_p3;
  wire pipe_p3_sfwd;
  wire [CL2_MSHR_W-1:0] pipe_p3_sfwd_idx;
  wire [CL2_STAG_IDX_W-1:0] pipe_p2_snp_idx;
  wire [CL2_CORE_W-1:0] pipe_p2_core;
  wire [CL2_STAG_IDX_W-1:0] pipe_p3_snp_idx;
  wire [CL2_CORE_W-1:0] pipe_p3_core;
  wire mshr_sfwd_resv;
  wire rsp_sfwd_ok;
  wire pipe_dcmd_valid;
  wire pipe_dcmd_write;
  wire [CL2_SET_W-1:0] pipe_dcmd_set;
  wire [CL2_WAY_W-1:0] pipe_dcmd_way;
  wire [CL2_LINE_W-1:0] pipe_dat_wdata;
  /* verilator lint_off UNUSEDSIGNAL */
  wire pipe_waypred_hit;  // observed by the testbench and the bound checkers
  /* verilator lint_on UNUSEDSIGNAL */
  wire pipe_waypred_miss;
  wire pipe_proto_err;
  wire [CL2_LA_W-1:0] pipe_proto_err_line;
  wire pipe_p4_lookup;
  wire pipe_p4_lookup_hit;
  wire [CL2_SRC_W-1:0] pipe_p4_src;
  wire pipe_pf_issue;
  wire pipe_pf_useful;
  wire pipe_pf_first_hit;

  // OPCODE, AMO AND FORWARD QUALIFIERS
  wire req_mrg;
  wire [CL2_REQ_OP_W-1:0] req_opcode;
  wire amo_unsupp;
  wire amo_misaligned;
  wire sfwd_core_ok;
  wire fwd_resv_any;
  wire merge_lbb;

  // ARBITER
  wire arb_next_mshr_v;
  wire [CL2_MSHR_W-1:0] arb_next_mshr;
  wire arb_next_slot_v;
  wire [CL2_CORE_W-1:0] arb_next_slot;
  wire arb_pick_valid;
  wire arb_pick_replay;
  wire arb_pick_send;
  wire arb_pick_install;
  wire arb_pick_srsp;
  wire [CL2_MSHR_W-1:0] arb_pick_mshr;
  wire [CL2_CORE_W-1:0] arb_pick_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CL2_NSRC*3-1:0] arb_rsp_avail_flat;  // observed by the testbench and the bound checkers
  /* verilator lint_on UNUSEDSIGNAL */

  // MSHR FILE
  wire [CL2_MSHR_W-1:0] mshr_free_idx;
  wire mshr_free_ok;
  wire [CL2_LA_W-1:0] mshr_rd_line;
  wire mshr_rd_crit;
  wire [CL2_REQ_OP_W-1:0] mshr_rd_opcode;
  wire [CL2_SRC_W-1:0] mshr_rd_src;
  wire [CL2_TXN_W-1:0] mshr_rd_txn;
  wire [CL2_TRACKER_W-1:0] mshr_rd_tracker;
  wire [CL2_WAY_W-1:0] mshr_rd_way;
  wire mshr_rd_lbsel;
  wire mshr_rd_fill_err;
  wire mshr_rd_fill_dec;
  wire [CL2_DIR_W-1:0] mshr_rd_dir;
  wire [CL2_MSHRS-1:0] mshr_want_replay;
  wire [CL2_MSHRS-1:0] mshr_want_send;
  wire [CL2_MSHRS-1:0] mshr_want_install;
  wire [CL2_MSHRS-1:0] mshr_lbsel;
  wire [CL2_MSHRS*CL2_LA_W-1:0] mshr_line_flat;
  wire [CL2_MSHRS-1:0] mshr_valid;
  wire [CL2_MSHRS-1:0] mshr_linked;
  wire [CL2_MSHRS-1:0] mshr_tail;
  wire mshr_retire;
  wire [CL2_MSHRS-1:0] mshr_pin_v;
  wire [CL2_MSHRS*CL2_WAY_W-1:0] mshr_pin_way_flat;
  wire [CL2_MSHRS-1:0] mshr_miss;
  wire [CL2_MSHRS-1:0] mshr_sent;
  wire [CL2_MSHRS-1:0] mshr_installed;
  wire [CL2_MSHRS-1:0] mshr_inpipe;
  wire [CL2_MSHRS-1:0] mshr_ar_done;
  wire mshr_ar_free;
  wire mshr_lba_we;
  wire [CL2_MSHR_W:0] mshr_lba_waddr;
  wire [CL2_BEAT_W-1:0] mshr_lba_wdata;
  wire mshr_fill_err;
  wire [CL2_LA_W-1:0] mshr_fill_err_line;
  wire mshr_fwd_resv;
  wire mshr_fwd_cancel;
  wire mshr_fwd_go;
  wire mshr_fwd_port_go;
  wire [CL2_BEAT_W-1:0] mshr_fwd_data0;
  wire [CL2_BEAT_W-1:0] mshr_fwd_data1;
  wire [CL2_SRC_W-1:0] mshr_fwd_dest;
  wire [CL2_TXN_W-1:0] mshr_fwd_txn;
  wire [CL2_TRACKER_W-1:0] mshr_fwd_tracker;
  wire mshr_fwd_crit;
  wire [CL2_LA_W-1:0] mshr_fwd_line;

  // TRACKER, SNOOPS, VICTIMS, SLOTS, RESPONSES
  wire [CL2_TRACKER_W-1:0] trk_free_idx;
  wire trk_free_ok;
  wire [CL2_NCORE-1:0] trk_block;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CL2_TRACKERS-1:0] trk_reserved;  // observed by the testbench and the bound checkers
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CL2_TRACKERS-1:0] trk_active;  // observed by the testbench and the bound checkers
  /* verilator lint_on UNUSEDSIGNAL */
  wire snp_done_v;
  wire [CL2_STAG_IDX_W-1:0] snp_done_idx;
  wire [CL2_LA_W-1:0] snp_query_line;
  wire [CL2_NCORE-1:0] snp_core_busy;
  wire [CL2_NCORE*CL2_LA_W-1:0] snp_busy_line_flat;
  wire [CL2_VICTIMS*CL2_LA_W-1:0] vic_line_flat;
  wire [CL2_VICTIMS-1:0] vic_valid;
  wire vic_any_free;
  wire [CL2_VICTIM_W-1:0] vic_free_idx;
  wire vic_retire;
  wire vic_ecc_v;
  wire vic_ecc_uncorr;
  wire [CL2_SYNDROME_W-1:0] vic_ecc_syndrome;
  wire [CL2_LA_W-1:0] vic_ecc_line;
  wire vic_ram_ecc_v;
  wire vic_ram_ecc_uncorr;
  wire [CL2_SYNDROME_W-1:0] vic_ram_ecc_syndrome;
  wire [CL2_LA_W-1:0] vic_ram_ecc_line;
  wire [CL2_VICTIM_W-1:0] vic_ram_ecc_idx;
  wire [CL2_NCORE-1:0] wb_want;
  wire [CL2_NCORE-1:0] wb_need_ack;
  wire [CL2_NCORE-1:0] pipe_wback_held;
  wire [CL2_SRSP_OP_W-1:0] wb_rd_opcode;
  wire [CL2_LA_W-1:0] wb_rd_line;
  wire [CL2_STAG_W-1:0] wb_rd_stag;
  wire [CL2_TXN_W-1:0] wb_rd_txn;
  wire [CL2_LINE_W-1:0] wb_p4_data;
  wire rsp_early_ok;
  wire rsp_fwd_ok;
  wire rsp_lb_re;
  wire rsp_lb_rsel;
  wire [CL2_MSHR_W:0] rsp_lb_raddr;
  wire rsp_ecc_v;
  wire rsp_ecc_uncorr;
  wire [CL2_SYNDROME_W-1:0] rsp_ecc_syndrome;
  wire [CL2_LA_W-1:0] rsp_ecc_line;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] rsp_busy;  // observed by the testbench and the bound checkers
  /* verilator lint_on UNUSEDSIGNAL */

  // DIRECTORY REPAIR
  wire pipe_p4_rspd_watch;
  wire rsp_fix_v;
  wire [CL2_LA_W-1:0] rsp_fix_line;
  wire [CL2_CORE_W-1:0] rsp_fix_core;
  wire [3:0] rsp_watch_v;
  wire [4*CL2_LA_W-1:0] rsp_watch_line_flat;
  wire fix_valid;
  wire arb_fix_take;
  wire arb_pick_fix;
  wire [CL2_LA_W-1:0] fix_pick_line;
  wire [CL2_CORE_W-1:0] fix_pick_core;
  wire [3:0] fix_pend_v;
  wire [4*CL2_LA_W-1:0] fix_line_flat;
  /* verilator lint_off UNUSEDSIGNAL */
  wire fix_full;  // observed by the bound checkers
  /* verilator lint_on UNUSEDSIGNAL */

  cl2_bank_fix #(
      .BANKS(BANKS),
      .SETS (SETS)
  ) u_fix (
      .clk          (clk),
      .rst_n        (rst_n),
      .rsp_fix_v    (rsp_fix_v),
      .rsp_fix_line (rsp_fix_line),
      .rsp_fix_core (rsp_fix_core),
      .arb_fix_take (arb_fix_take),
      .fix_valid    (fix_valid),
      .fix_pick_line(fix_pick_line),
      .fix_pick_core(fix_pick_core),
      .fix_line_flat(fix_line_flat),
      .fix_pend_v   (fix_pend_v),
      .fix_full     (fix_full)
  );

  // MAINTENANCE
  wire mnt_valid;
  wire [CL2_MOP_W-1:0] mnt_op;
  wire [CL2_LA_W-1:0] mnt_line;
  wire [CL2_SET_W-1:0] mnt_set;
  wire [CL2_WAY_W-1:0] mnt_way;
  wire arb_pick_mnt;
  wire mnt_take;
  wire [CL2_MOP_W-1:0] pipe_p0_mop;
  wire [CL2_WAY_W-1:0] pipe_p0_mway;
  wire [CL2_WAY_W-1:0] mshr_rd_mway;
  wire mshr_rd_mnt;
  wire [CL2_MOP_W-1:0] mshr_rd_mop;
  wire [CL2_MSHRS-1:0] mshr_mnt;
  wire pipe_p4_relink;
  wire pipe_p4_nolink;
  wire mshr_rd_linked;
  wire pipe_p4_mnt_done;
  wire pipe_p4_mnt_vic;
  wire pipe_p4_evict;

  // MERGE PATH
  wire pipe_p4_rmw;
  wire [CL2_RMW_KIND_W-1:0] pipe_p4_rmw_kind;
  wire pipe_p4_amo_resv;
  wire pipe_p4_rmw_full;
  wire pipe_p4_rmw_nodata;
  wire mshr_rd_rmw;
  wire mshr_rd_nowrite;
  wire [CL2_MSHRS-1:0] mshr_mrg;
  wire mrg_lbb_we;
  wire [CL2_MSHR_W-1:0] mrg_lbb_waddr;
  wire [CL2_LINE_W-1:0] mrg_lbb_wdata;
  wire mrg_lbb_busy;
  wire mrg_done_v;
  wire [CL2_MSHR_W-1:0] mrg_done_mshr;
  wire mrg_done_write;
  wire mrg_amo_v;
  wire [CL2_SRC_W-1:0] mrg_amo_dest;
  wire [CL2_TXN_W-1:0] mrg_amo_txn;
  wire [CL2_STATUS_W-1:0] mrg_amo_status;
  wire [CL2_AMO_W-1:0] mrg_amo_old;
  wire mrg_ecc_v;
  wire mrg_ecc_uncorr;
  wire [CL2_SYNDROME_W-1:0] mrg_ecc_syndrome;
  wire [CL2_LA_W-1:0] mrg_ecc_line;

  // DATA ARRAY AND LINE BUFFERS
  wire dat_rd_valid;
  wire [CL2_LINE_W-1:0] dat_rd_line;
  wire dat_rd_corrected;
  wire dat_rd_uncorrectable;
  wire [CL2_SYNDROME_W-1:0] dat_rd_syndrome;
  wire [CL2_WORDS-1:0] dat_rd_corr_word;
  wire [CL2_WORDS-1:0] dat_rd_uncorr_word;
  wire [CL2_BEAT_W-1:0] lba_rdata;
  wire [CL2_BEAT_W-1:0] lbb_rdata;

  assign bank_init_done = init_done;

  // REQUEST QUALIFIERS
  cl2_bank_request u_request (
      .xbar_req_opcode   (xbar_req_opcode),
      .xbar_req_offset   (xbar_req_addr[2:0]),
      .xbar_req_amo_op   (xbar_req_amo_op),
      .xbar_req_amo_size (xbar_req_amo_size),
      .req_mrg           (req_mrg),
      .req_opcode        (req_opcode),
      .amo_unsupp        (amo_unsupp),
      .amo_misaligned    (amo_misaligned),
      .mshr_src_flat     (mshr_src_flat),
      .pipe_p3_sfwd_idx  (pipe_p3_sfwd_idx),
      .mshr_sfwd_ok      (mshr_sfwd_ok),
      .sfwd_core_ok      (sfwd_core_ok),
      .mshr_fwd_resv     (mshr_fwd_resv),
      .mshr_sfwd_resv    (mshr_sfwd_resv),
      .fwd_resv_any      (fwd_resv_any),
      .pipe_p4_merge     (pipe_p4_merge),
      .pipe_p4_merge_data(pipe_p4_merge_data),
      .merge_lbb         (merge_lbb)
  );

  // ARBITER
  cl2_bank_arb #(
      .BANKS(BANKS),
      .SETS (SETS)
  ) u_arb (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_done           (init_done),
      .bank_req_open       (bank_req_open),
      .bank_src_ok         (bank_src_ok),
      .xbar_req_valid      (xbar_req_valid),
      .xbar_req_src        (xbar_req_src),
      .xbar_req_mrg        (req_mrg),
      .xbar_rsp_free       (xbar_rsp_free),
      .xbar_wback_free     (xbar_wback_free),
      .mshr_free_ok        (mshr_free_ok),
      .trk_free_ok         (trk_free_ok),
      .mshr_valid          (mshr_valid),
      .mshr_want_replay    (mshr_want_replay),
      .mshr_want_send      (mshr_want_send),
      .mshr_want_install   (mshr_want_install),
      .mshr_lbsel          (mshr_lbsel),
      .pipe_p4_merge_lbb   (merge_lbb),
      .pipe_p4_merge_mshr  (pipe_p4_merge_mshr),
      .mshr_mrg            (mshr_mrg),
      .mshr_mnt            (mshr_mnt),
      .mnt_req_valid       (mnt_valid),
      .fix_valid           (fix_valid),
      .arb_fix_take        (arb_fix_take),
      .wb_want             (wb_want),
      .wb_need_ack         (wb_need_ack),
      .pipe_p4_release_slot(pipe_p4_release_slot),
      .pipe_p4_return_wback(pipe_p4_return_wback),
      .pipe_p4_release_dest(pipe_p4_release_dest),
      .mshr_src_hot        (mshr_src_hot),
      .mshr_fwd_resv       (fwd_resv_any),
      .mshr_fwd_cancel     (mshr_fwd_cancel),
      .mshr_fwd_dest       (mshr_fwd_dest),
      .mshr_fwd_query_dest (mshr_fwd_query_dest),
      .arb_fwd_ok_vec      (arb_fwd_ok_vec),
      .arb_fwd_own_vec     (arb_fwd_own_vec),
      .arb_fwd_other_vec   (arb_fwd_other_vec),
      .pipe_p0_drop        (pipe_p0_drop),
      .arb_next_mshr_v     (arb_next_mshr_v),
      .arb_next_mshr       (arb_next_mshr),
      .arb_next_slot_v     (arb_next_slot_v),
      .arb_next_slot       (arb_next_slot),
      .arb_pick_valid      (arb_pick_valid),
      .arb_pick_replay     (arb_pick_replay),
      .arb_pick_send       (arb_pick_send),
      .arb_pick_install    (arb_pick_install),
      .arb_pick_srsp       (arb_pick_srsp),
      .arb_pick_mshr       (arb_pick_mshr),
      .arb_pick_slot       (arb_pick_slot),
      .arb_pick_mnt        (arb_pick_mnt),
      .arb_pick_fix        (arb_pick_fix),
      .arb_rsp_avail_flat  (arb_rsp_avail_flat)
  );

  // PIPELINE
  cl2_bank_pipe #(
      .BANKS      (BANKS),
      .SETS       (SETS),
      .HAS_ATOMICS(HAS_ATOMICS)
  ) u_pipe (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_bank_id          (bank_id_q),
      .pipe_init_done       (init_done),
      .xbar_req_valid       (xbar_req_valid),
      .xbar_req_src         (xbar_req_src),
      .xbar_req_opcode      (req_opcode),
      .xbar_req_addr        (xbar_req_addr),
      .xbar_req_txn         (xbar_req_txn),
      .xbar_amo_unsupp      (amo_unsupp),
      .xbar_amo_misalign    (amo_misaligned),
      .arb_pick_valid       (arb_pick_valid),
      .arb_pick_replay      (arb_pick_replay),
      .arb_pick_send        (arb_pick_send),
      .arb_pick_install     (arb_pick_install),
      .arb_pick_srsp        (arb_pick_srsp),
      .arb_pick_mshr        (arb_pick_mshr),
      .arb_pick_slot        (arb_pick_slot),
      .arb_pick_mnt         (arb_pick_mnt),
      .arb_pick_fix         (arb_pick_fix),
      .fix_pick_line        (fix_pick_line),
      .fix_pick_core        (fix_pick_core),
      .fix_pend_v           (fix_pend_v),
      .fix_line_flat        (fix_line_flat),
      .rsp_watch_v          (rsp_watch_v),
      .rsp_watch_line_flat  (rsp_watch_line_flat),
      .pipe_p4_rspd_watch   (pipe_p4_rspd_watch),
      .mnt_op               (mnt_op),
      .mnt_line             (mnt_line),
      .mnt_set              (mnt_set),
      .mnt_way              (mnt_way),
      .pipe_p0_drop         (pipe_p0_drop),
      .mshr_free_idx        (mshr_free_idx),
      .trk_free_idx         (trk_free_idx),
      .pipe_p0_alloc        (pipe_p0_alloc),
      .pipe_p0_alloc_mshr   (pipe_p0_alloc_mshr),
      .pipe_p0_alloc_trk    (pipe_p0_alloc_trk),
      .pipe_p0_alloc_trk_idx(pipe_p0_alloc_trk_idx),
      .pipe_p0_line         (pipe_p0_line),
      .pipe_p0_crit         (pipe_p0_crit),
      .pipe_p0_opcode       (pipe_p0_opcode),
      .pipe_p0_src          (pipe_p0_src),
      .pipe_p0_txn          (pipe_p0_txn),
      .mshr_rd_line         (mshr_rd_line),
      .mshr_rd_crit         (mshr_rd_crit),
      .mshr_rd_opcode       (mshr_rd_opcode),
      .mshr_rd_src          (mshr_rd_src),
      .mshr_rd_txn          (mshr_rd_txn),
      .mshr_rd_tracker      (mshr_rd_tracker),
      .mshr_rd_way          (mshr_rd_way),
      .mshr_rd_lbsel        (mshr_rd_lbsel),
      .mshr_rd_fill_err     (mshr_rd_fill_err),
      .mshr_rd_fill_dec     (mshr_rd_fill_dec),
      .mshr_rd_dir          (mshr_rd_dir),
      .mshr_rd_nowrite      (mshr_rd_nowrite),
      .mshr_rd_rmw          (mshr_rd_rmw),
      .mshr_rd_mnt          (mshr_rd_mnt),
      .mshr_rd_mop          (mshr_rd_mop),
      .mshr_rd_mway         (mshr_rd_mway),
      .mshr_rd_linked       (mshr_rd_linked),
      .pipe_p0_mop          (pipe_p0_mop),
      .pipe_p0_mway         (pipe_p0_mway),
      .wb_rd_opcode         (wb_rd_opcode),
      .wb_rd_line           (wb_rd_line),
      .wb_rd_stag           (wb_rd_stag),
      .wb_rd_txn            (wb_rd_txn),
      .pipe_p3_slot         (pipe_p3_slot),
      .pipe_p4_slot         (pipe_p4_slot),
      .wb_p4_data           (wb_p4_data),
      .mshr_line_flat       (mshr_line_flat),
      .mshr_valid           (mshr_valid),
      .mshr_linked          (mshr_linked),
      .mshr_tail            (mshr_tail),
      .mshr_retire          (mshr_retire),
      .mshr_pin_v           (mshr_pin_v),
      .mshr_pin_way_flat    (mshr_pin_way_flat),
      .mshr_miss            (mshr_miss),
      .mshr_sent            (mshr_sent),
      .mshr_installed       (mshr_installed),
      .mshr_inpipe          (mshr_inpipe),
      .mshr_ar_done         (mshr_ar_done),
      .mshr_ar_free         (mshr_ar_free),
      .snp_core_busy        (snp_core_busy),
      .snp_busy_line_flat   (snp_busy_line_flat),
      .vic_line_flat        (vic_line_flat),
      .vic_valid            (vic_valid),
      .vic_any_free         (vic_any_free),
      .vic_free_idx         (vic_free_idx),
      .vic_retire           (vic_retire),
      .ctl_part_mask        (part_mask_q),
      .ctl_mask_write       (mask_write_q),
      .rsp_early_ok         (rsp_early_ok),
      .pipe_p2_early_resv   (pipe_p2_early_resv),
      .pipe_p3_ar           (pipe_p3_ar),
      .pipe_p3_ar_mshr      (pipe_p3_ar_mshr),
      .pipe_p3_ar_line      (pipe_p3_ar_line),
      .pipe_p3_ar_half      (pipe_p3_ar_half),
      .pipe_p4_mshr_v       (pipe_p4_mshr_v),
      .pipe_p4_mshr         (pipe_p4_mshr),
      .pipe_p4_new          (pipe_p4_new),
      .pipe_p4_retire       (pipe_p4_retire),
      .pipe_p4_wait_mshr    (pipe_p4_wait_mshr),
      .pipe_p4_pred         (pipe_p4_pred),
      .pipe_p4_wait_victim  (pipe_p4_wait_victim),
      .pipe_p4_victim       (pipe_p4_victim),
      .pipe_p4_wait_way     (pipe_p4_wait_way),
      .pipe_p4_replay       (pipe_p4_replay),
      .pipe_p4_pin          (pipe_p4_pin),
      .pipe_p4_miss         (pipe_p4_miss),
      .pipe_p4_way          (pipe_p4_way),
      .pipe_p4_dir_final    (pipe_p4_dir_final),
      .pipe_p4_ar_defer     (pipe_p4_ar_defer),
      .pipe_p4_installed    (pipe_p4_installed),
      .pipe_p4_sent         (pipe_p4_sent),
      .pipe_p4_merge        (pipe_p4_merge),
      .pipe_p4_merge_mshr   (pipe_p4_merge_mshr),
      .pipe_p4_merge_data   (pipe_p4_merge_data),
      .pipe_p4_core         (pipe_p4_core),
      .pipe_p4_join         (pipe_p4_join),
      .pipe_p4_join_mshr    (pipe_p4_join_mshr),
      .mshr_join_ok         (mshr_join_ok),
      .mshr_reader_wait     (mshr_reader_wait),
      .mshr_rd_vsrc         (mshr_rd_vsrc),
      .mshr_rd_victim       (mshr_rd_victim),
      .mshr_rd_lbhit        (mshr_rd_lbhit),
      .mshr_src_flat        (mshr_src_flat),
      .mshr_sfwd_opcode     (mshr_sfwd_opcode),
      .mshr_sfwd_ok         (sfwd_core_ok),
      .snp_last_p3          (snp_last_p3),
      .snp_match_p3         (snp_match_p3),
      .snp_inval_p3         (snp_inval_p3),
      .pipe_p3_sfwd         (pipe_p3_sfwd),
      .pipe_p3_sfwd_idx     (pipe_p3_sfwd_idx),
      .pipe_p2_snp_idx      (pipe_p2_snp_idx),
      .pipe_p2_core         (pipe_p2_core),
      .pipe_p3_snp_idx      (pipe_p3_snp_idx),
      .pipe_p3_core         (pipe_p3_core),
      .vic_takeable         (vic_takeable),
      .vic_take_data        (vic_take_data),
      .pipe_p4_wait_take    (pipe_p4_wait_take),
      .pipe_p4_take         (pipe_p4_take),
      .pipe_p4_vic_claim    (pipe_p4_vic_claim),
      .pipe_p4_vic_claim_idx(pipe_p4_vic_claim_idx),
      .pipe_p4_vic_drop     (pipe_p4_vic_drop),
      .pipe_p4_vic_drop_idx (pipe_p4_vic_drop_idx),
      .pipe_p3_take_idx     (pipe_p3_take_idx),
      .pipe_p4_srsp_done    (pipe_p4_srsp_done),
      .pipe_p4_srsp_retry   (pipe_p4_srsp_retry),
      .pipe_p4_trk_act      (pipe_p4_trk_act),
      .pipe_p4_trk_idx      (pipe_p4_trk_idx),
      .pipe_p4_line         (pipe_p4_line),
      .pipe_p4_trk_core     (pipe_p4_trk_core),
      .pipe_p4_trk_free     (pipe_p4_trk_free),
      .pipe_p4_snp_new      (pipe_p4_snp_new),
      .pipe_p4_snp_idx      (pipe_p4_snp_idx),
      .pipe_p4_snp_targets  (pipe_p4_snp_targets),
      .pipe_p4_snp_opcode   (pipe_p4_snp_opcode),
      .pipe_p4_snp_line     (pipe_p4_snp_line),
      .pipe_p4_snp_close    (pipe_p4_snp_close),
      .pipe_p4_snp_close_idx(pipe_p4_snp_close_idx),
      .pipe_p4_snp_finish   (pipe_p4_snp_finish),
      .pipe_p4_vic_alloc    (pipe_p4_vic_alloc),
      .pipe_p4_vic_idx      (pipe_p4_vic_idx),
      .pipe_p4_vic_line     (pipe_p4_vic_line),
      .pipe_p4_vic_holders  (pipe_p4_vic_holders),
      .pipe_p4_vic_dirty    (pipe_p4_vic_dirty),
      .pipe_p4_vic_upd      (pipe_p4_vic_upd),
      .pipe_p4_vic_upd_idx  (pipe_p4_vic_upd_idx),
      .pipe_p4_vic_upd_data (pipe_p4_vic_upd_data),
      .pipe_vic_rd_v        (pipe_vic_rd_v),
      .pipe_vic_rd_idx      (pipe_vic_rd_idx),
      .pipe_p4_rspd         (pipe_p4_rspd),
      .pipe_p4_rspd_early   (pipe_p4_rspd_early),
      .pipe_p4_rspd_lb      (pipe_p4_rspd_lb),
      .pipe_p4_rspd_lbsel   (pipe_p4_rspd_lbsel),
      .pipe_p4_rspd_err     (pipe_p4_rspd_err),
      .pipe_p4_rspd_dec     (pipe_p4_rspd_dec),
      .pipe_p4_rspd_ecc     (pipe_p4_rspd_ecc),
      .pipe_p4_rsp_opcode   (pipe_p4_rsp_opcode),
      .pipe_p4_rsp_txn      (pipe_p4_rsp_txn),
      .pipe_p4_rsp_ctag     (pipe_p4_rsp_ctag),
      .pipe_p4_rsp_dest     (pipe_p4_rsp_dest),
      .pipe_p4_rsp_crit     (pipe_p4_rsp_crit),
      .pipe_p4_rspc         (pipe_p4_rspc),
      .pipe_p4_rspc_status  (pipe_p4_rspc_status),
      .pipe_p4_release_slot (pipe_p4_release_slot),
      .pipe_p4_return_wback (pipe_p4_return_wback),
      .pipe_p4_release_dest (pipe_p4_release_dest),
      .pipe_wback_held      (pipe_wback_held),
      .pipe_lb_re           (pipe_lb_re),
      .pipe_lb_rsel         (pipe_lb_rsel),
      .pipe_lb_raddr        (pipe_lb_raddr),
      .lba_rdata            (lba_rdata),
      .lbb_rdata            (lbb_rdata),
      .pipe_lbb_we          (pipe_lbb_we),
      .pipe_lbb_waddr       (pipe_lbb_waddr),
      .pipe_lbb_wdata       (pipe_lbb_wdata),
      .pipe_p4_lbhit        (pipe_p4_lbhit),
      .pipe_p4_sfwd         (pipe_p4_sfwd),
      .pipe_p4_sfwd_idx     (pipe_p4_sfwd_idx),
      .pipe_p4_sfwd_opcode  (pipe_p4_sfwd_opcode),
      .dat_rd_line          (dat_rd_line),
      .dat_rd_corrected     (dat_rd_corrected),
      .dat_rd_uncorrectable (dat_rd_uncorrectable),
      .dat_rd_syndrome      (dat_rd_syndrome),
      .pipe_cap_ecc_v       (pipe_cap_ecc_v),
      .pipe_cap_ecc_uncorr  (pipe_cap_ecc_uncorr),
      .pipe_cap_ecc_syndrome(pipe_cap_ecc_syndrome),
      .pipe_cap_ecc_line    (pipe_cap_ecc_line),
      .pipe_dcmd_valid      (pipe_dcmd_valid),
      .pipe_dcmd_write      (pipe_dcmd_write),
      .pipe_dcmd_set        (pipe_dcmd_set),
      .pipe_dcmd_way        (pipe_dcmd_way),
      .pipe_dat_wdata       (pipe_dat_wdata),
      .pipe_waypred_hit     (pipe_waypred_hit),
      .pipe_waypred_miss    (pipe_waypred_miss),
      .pipe_proto_err       (pipe_proto_err),
      .pipe_proto_err_line  (pipe_proto_err_line),
      .pipe_p4_lookup       (pipe_p4_lookup),
      .pipe_p4_lookup_hit   (pipe_p4_lookup_hit),
      .pipe_p4_src          (pipe_p4_src),
      .pipe_pf_issue        (pipe_pf_issue),
      .pipe_pf_useful       (pipe_pf_useful),
      .pipe_pf_first_hit    (pipe_pf_first_hit),
      .pipe_p4_rmw          (pipe_p4_rmw),
      .pipe_p4_rmw_kind     (pipe_p4_rmw_kind),
      .pipe_p4_amo_resv     (pipe_p4_amo_resv),
      .pipe_p4_rmw_full     (pipe_p4_rmw_full),
      .pipe_p4_rmw_nodata   (pipe_p4_rmw_nodata),
      .mrg_lbb_busy         (mrg_lbb_busy),
      .pipe_p4_relink       (pipe_p4_relink),
      .pipe_p4_nolink       (pipe_p4_nolink),
      .pipe_p4_mnt_done     (pipe_p4_mnt_done),
      .pipe_p4_mnt_vic      (pipe_p4_mnt_vic),
      .pipe_p4_evict        (pipe_p4_evict)
  );

  // MSHR FILE
  cl2_mshr #(
      .BANKS(BANKS),
      .SETS (SETS),
      .MSHRS(MSHRS)
  ) u_mshr (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pipe_p0_alloc        (pipe_p0_alloc),
      .pipe_p0_alloc_mshr   (pipe_p0_alloc_mshr),
      .pipe_p0_line         (pipe_p0_line),
      .pipe_p0_crit         (pipe_p0_crit),
      .pipe_p0_opcode       (pipe_p0_opcode),
      .pipe_p0_src          (pipe_p0_src),
      .pipe_p0_txn          (pipe_p0_txn),
      .pipe_p0_alloc_trk_idx(pipe_p0_alloc_trk_idx),
      .pipe_p0_mop          (pipe_p0_mop),
      .pipe_p0_mway         (pipe_p0_mway),
      .mshr_free_idx        (mshr_free_idx),
      .mshr_free_ok         (mshr_free_ok),
      .arb_next_mshr_v      (arb_next_mshr_v),
      .arb_next_mshr        (arb_next_mshr),
      .pipe_p0_drop         (pipe_p0_drop),
      .arb_pick_mshr        (arb_pick_mshr),
      .mshr_rd_line         (mshr_rd_line),
      .mshr_rd_crit         (mshr_rd_crit),
      .mshr_rd_opcode       (mshr_rd_opcode),
      .mshr_rd_src          (mshr_rd_src),
      .mshr_rd_txn          (mshr_rd_txn),
      .mshr_rd_tracker      (mshr_rd_tracker),
      .mshr_rd_way          (mshr_rd_way),
      .mshr_rd_lbsel        (mshr_rd_lbsel),
      .mshr_rd_fill_err     (mshr_rd_fill_err),
      .mshr_rd_fill_dec     (mshr_rd_fill_dec),
      .mshr_rd_dir          (mshr_rd_dir),
      .mshr_rd_vsrc         (mshr_rd_vsrc),
      .mshr_rd_victim       (mshr_rd_victim),
      .mshr_rd_lbhit        (mshr_rd_lbhit),
      .mshr_rd_nowrite      (mshr_rd_nowrite),
      .mshr_rd_rmw          (mshr_rd_rmw),
      .mshr_rd_mnt          (mshr_rd_mnt),
      .mshr_rd_mop          (mshr_rd_mop),
      .mshr_rd_mway         (mshr_rd_mway),
      .mshr_rd_linked       (mshr_rd_linked),
      .mshr_mrg             (mshr_mrg),
      .mshr_mnt             (mshr_mnt),
      .mshr_want_replay     (mshr_want_replay),
      .mshr_want_send       (mshr_want_send),
      .mshr_want_install    (mshr_want_install),
      .mshr_lbsel           (mshr_lbsel),
      .mshr_line_flat       (mshr_line_flat),
      .mshr_valid           (mshr_valid),
      .mshr_linked          (mshr_linked),
      .mshr_tail            (mshr_tail),
      .mshr_retire          (mshr_retire),
      .mshr_pin_v           (mshr_pin_v),
      .mshr_pin_way_flat    (mshr_pin_way_flat),
      .mshr_miss            (mshr_miss),
      .mshr_sent            (mshr_sent),
      .mshr_installed       (mshr_installed),
      .mshr_inpipe          (mshr_inpipe),
      .mshr_ar_done         (mshr_ar_done),
      .pipe_p4_mshr_v       (pipe_p4_mshr_v),
      .pipe_p4_mshr         (pipe_p4_mshr),
      .pipe_p4_new          (pipe_p4_new),
      .pipe_p4_retire       (pipe_p4_retire),
      .pipe_p4_wait_mshr    (pipe_p4_wait_mshr),
      .pipe_p4_pred         (pipe_p4_pred),
      .pipe_p4_wait_victim  (pipe_p4_wait_victim),
      .pipe_p4_victim       (pipe_p4_victim),
      .pipe_p4_wait_take    (pipe_p4_wait_take),
      .pipe_p4_take         (pipe_p4_take),
      .pipe_p4_wait_way     (pipe_p4_wait_way),
      .pipe_p4_replay       (pipe_p4_replay),
      .pipe_p4_pin          (pipe_p4_pin),
      .pipe_p4_miss         (pipe_p4_miss),
      .pipe_p4_way          (pipe_p4_way),
      .pipe_p4_dir_final    (pipe_p4_dir_final),
      .pipe_p4_ar_defer     (pipe_p4_ar_defer),
      .pipe_p4_installed    (pipe_p4_installed),
      .pipe_p4_sent         (pipe_p4_sent),
      .pipe_p4_merge        (pipe_p4_merge),
      .pipe_p4_merge_mshr   (pipe_p4_merge_mshr),
      .pipe_p4_merge_data   (pipe_p4_merge_data),
      .pipe_p4_core         (pipe_p4_core),
      .pipe_p4_join         (pipe_p4_join),
      .pipe_p4_join_mshr    (pipe_p4_join_mshr),
      .pipe_p4_lbhit        (pipe_p4_lbhit),
      .pipe_p4_rmw          (pipe_p4_rmw),
      .pipe_p4_relink       (pipe_p4_relink),
      .pipe_p4_nolink       (pipe_p4_nolink),
      .pipe_p4_line         (pipe_p4_line),
      .mrg_done_v           (mrg_done_v),
      .mrg_done_mshr        (mrg_done_mshr),
      .mrg_done_write       (mrg_done_write),
      .mshr_join_ok         (mshr_join_ok),
      .mshr_reader_wait     (mshr_reader_wait),
      .snp_done_v           (snp_done_v),
      .snp_done_idx         (snp_done_idx),
      .vic_valid            (vic_valid),
      .vic_takeable         (vic_takeable),
      .vic_retire           (vic_retire),
      .ctl_mask_write       (mask_write_q),
      .pipe_p3_ar           (pipe_p3_ar),
      .pipe_p3_ar_mshr      (pipe_p3_ar_mshr),
      .pipe_p3_ar_line      (pipe_p3_ar_line),
      .pipe_p3_ar_half      (pipe_p3_ar_half),
      .mshr_ar_free         (mshr_ar_free),
      .bank_ar_valid        (bank_ar_valid),
      .bank_ar_line         (bank_ar_line),
      .bank_ar_half         (bank_ar_half),
      .bank_ar_mshr         (bank_ar_mshr),
      .axm_ar_ready         (axm_ar_ready),
      .axm_r_valid          (axm_r_valid),
      .axm_r_mshr           (axm_r_mshr),
      .axm_r_half           (axm_r_half),
      .axm_r_last           (axm_r_last),
      .axm_r_err            (axm_r_err),
      .axm_r_dec            (axm_r_dec),
      .axm_r_data           (axm_r_data),
      .mshr_lba_we          (mshr_lba_we),
      .mshr_lba_waddr       (mshr_lba_waddr),
      .mshr_lba_wdata       (mshr_lba_wdata),
      .mshr_fill_err        (mshr_fill_err),
      .mshr_fill_err_line   (mshr_fill_err_line),
      .rsp_fwd_ok           (rsp_fwd_ok),
      .rsp_sfwd_ok          (rsp_sfwd_ok),
      .arb_fwd_ok_vec       (arb_fwd_ok_vec),
      .arb_fwd_own_vec      (arb_fwd_own_vec),
      .arb_fwd_other_vec    (arb_fwd_other_vec),
      .xbar_req_valid       (xbar_req_valid),
      .xbar_req_src         (xbar_req_src),
      .mshr_fwd_query_dest  (mshr_fwd_query_dest),
      .mshr_src_flat        (mshr_src_flat),
      .mshr_src_hot         (mshr_src_hot),
      .mshr_fwd_resv        (mshr_fwd_resv),
      .mshr_fwd_cancel      (mshr_fwd_cancel),
      .mshr_fwd_go          (mshr_fwd_go),
      .mshr_fwd_port_go     (mshr_fwd_port_go),
      .mshr_fwd_data0       (mshr_fwd_data0),
      .mshr_fwd_data1       (mshr_fwd_data1),
      .mshr_fwd_dest        (mshr_fwd_dest),
      .mshr_fwd_txn         (mshr_fwd_txn),
      .mshr_fwd_tracker     (mshr_fwd_tracker),
      .mshr_fwd_crit        (mshr_fwd_crit),
      .mshr_fwd_line        (mshr_fwd_line),
      .mshr_fwd_opcode      (mshr_fwd_opcode),
      .pipe_p3_sfwd_idx     (pipe_p3_sfwd_idx),
      .mshr_sfwd_opcode     (mshr_sfwd_opcode),
      .mshr_sfwd_ok         (mshr_sfwd_ok),
      .pipe_p3_sfwd         (pipe_p3_sfwd),
      .mshr_sfwd_resv       (mshr_sfwd_resv),
      .pipe_p4_sfwd_idx     (pipe_p4_sfwd_idx),
      .pipe_p4_sfwd         (pipe_p4_sfwd),
      .pipe_p4_sfwd_opcode  (pipe_p4_sfwd_opcode),
      .pipe_p4_sfwd_data    (wb_p4_data)
  );

  // COMPLETION TRACKER
  cl2_ctrack #(
      .BANKS(BANKS),
      .SETS (SETS)
  ) u_ctrack (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pipe_p0_alloc_trk    (pipe_p0_alloc_trk),
      .pipe_p0_alloc_trk_idx(pipe_p0_alloc_trk_idx),
      .trk_free_idx         (trk_free_idx),
      .trk_free_ok          (trk_free_ok),
      .pipe_p4_trk_act      (pipe_p4_trk_act),
      .pipe_p4_trk_idx      (pipe_p4_trk_idx),
      .pipe_p4_line         (pipe_p4_line),
      .pipe_p4_trk_core     (pipe_p4_trk_core),
      .pipe_p4_trk_free     (pipe_p4_trk_free),
      .mshr_fwd_go          (mshr_fwd_go),
      .mshr_fwd_tracker     (mshr_fwd_tracker),
      .mshr_fwd_line        (mshr_fwd_line),
      .mshr_fwd_core        (mshr_fwd_dest[CL2_CORE_W-1:0]),
      .xbar_ack_valid       (xbar_ack_valid),
      .xbar_ack_tracker     (xbar_ack_tracker),
      .snp_query_line       (snp_query_line),
      .trk_block            (trk_block),
      .trk_reserved         (trk_reserved),
      .trk_active           (trk_active)
  );

  // SNOOP ENGINE
  cl2_snoop #(
      .BANKS(BANKS),
      .SETS (SETS)
  ) u_snoop (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_bank_id          (bank_id_q),
      .pipe_p4_snp_new      (pipe_p4_snp_new),
      .pipe_p4_snp_idx      (pipe_p4_snp_idx),
      .pipe_p4_snp_targets  (pipe_p4_snp_targets),
      .pipe_p4_snp_opcode   (pipe_p4_snp_opcode),
      .pipe_p4_snp_line     (pipe_p4_snp_line),
      .pipe_p4_snp_close    (pipe_p4_snp_close),
      .pipe_p4_snp_close_idx(pipe_p4_snp_close_idx),
      .pipe_p4_snp_finish   (pipe_p4_snp_finish),
      .pipe_p4_core         (pipe_p4_core),
      .pipe_p2_snp_idx      (pipe_p2_snp_idx),
      .pipe_p2_core         (pipe_p2_core),
      .pipe_p3_snp_idx      (pipe_p3_snp_idx),
      .pipe_p3_core         (pipe_p3_core),
      .snp_match_p3         (snp_match_p3),
      .snp_inval_p3         (snp_inval_p3),
      .snp_last_p3          (snp_last_p3),
      .snp_done_v           (snp_done_v),
      .snp_done_idx         (snp_done_idx),
      .snp_query_line       (snp_query_line),
      .trk_block            (trk_block),
      .bank_snp_valid       (bank_snp_valid),
      .bank_snp_core        (bank_snp_core),
      .bank_snp_opcode      (bank_snp_opcode),
      .bank_snp_addr        (bank_snp_addr),
      .bank_snp_stag        (bank_snp_stag),
      .xbar_snp_ready       (xbar_snp_ready),
      .snp_core_busy        (snp_core_busy),
      .snp_busy_line_flat   (snp_busy_line_flat)
  );

  // VICTIM BUFFER
  cl2_victim #(
      .BANKS(BANKS),
      .SETS (SETS)
  ) u_victim (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pipe_p4_vic_alloc    (pipe_p4_vic_alloc),
      .pipe_p4_vic_idx      (pipe_p4_vic_idx),
      .pipe_p4_vic_line     (pipe_p4_vic_line),
      .pipe_p4_vic_holders  (pipe_p4_vic_holders),
      .pipe_p4_vic_dirty    (pipe_p4_vic_dirty),
      .pipe_p4_vic_upd      (pipe_p4_vic_upd),
      .pipe_p4_vic_upd_idx  (pipe_p4_vic_upd_idx),
      .pipe_p4_vic_upd_data (pipe_p4_vic_upd_data),
      .wb_p4_data           (wb_p4_data),
      .pipe_vic_rd_v        (pipe_vic_rd_v),
      .pipe_vic_rd_idx      (pipe_vic_rd_idx),
      .pipe_p4_vic_claim    (pipe_p4_vic_claim),
      .pipe_p4_vic_claim_idx(pipe_p4_vic_claim_idx),
      .pipe_p4_vic_drop     (pipe_p4_vic_drop),
      .pipe_p4_vic_drop_idx (pipe_p4_vic_drop_idx),
      .xbar_req_valid       (xbar_req_valid),
      .arb_pick_valid       (arb_pick_valid),
      .arb_pick_install     (arb_pick_install),
      .mshr_rd_vsrc         (mshr_rd_vsrc),
      .mshr_rd_victim       (mshr_rd_victim),
      .pipe_p3_take_idx     (pipe_p3_take_idx),
      .vic_takeable         (vic_takeable),
      .vic_take_data        (vic_take_data),
      .vic_take_poison      (vic_take_poison),
      .dat_rd_valid         (dat_rd_valid),
      .dat_rd_line          (dat_rd_line),
      .dat_rd_uncorrectable (dat_rd_uncorrectable),
      .dat_rd_corrected     (dat_rd_corrected),
      .dat_rd_syndrome      (dat_rd_syndrome),
      .snp_done_v           (snp_done_v),
      .snp_done_idx         (snp_done_idx),
      .vic_line_flat        (vic_line_flat),
      .vic_valid            (vic_valid),
      .vic_any_free         (vic_any_free),
      .vic_free_idx         (vic_free_idx),
      .vic_retire           (vic_retire),
      .bank_aw_valid        (bank_aw_valid),
      .bank_aw_line         (bank_aw_line),
      .axm_aw_ready         (axm_aw_ready),
      .bank_w_valid         (bank_w_valid),
      .bank_w_data          (bank_w_data),
      .bank_w_last          (bank_w_last),
      .axm_w_ready          (axm_w_ready),
      .vic_ecc_v            (vic_ecc_v),
      .vic_ecc_uncorr       (vic_ecc_uncorr),
      .vic_ecc_syndrome     (vic_ecc_syndrome),
      .vic_ecc_line         (vic_ecc_line),
      .vic_ram_ecc_v        (vic_ram_ecc_v),
      .vic_ram_ecc_uncorr   (vic_ram_ecc_uncorr),
      .vic_ram_ecc_syndrome (vic_ram_ecc_syndrome),
      .vic_ram_ecc_line     (vic_ram_ecc_line),
      .vic_ram_ecc_idx      (vic_ram_ecc_idx)
  );

  // WRITEBACK SLOTS
  cl2_wbslot #(
      .BANKS(BANKS),
      .SETS (SETS)
  ) u_wbslot (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done         (init_done),
      .bank_srsp_ready   (bank_srsp_ready),
      .xbar_srsp_valid   (xbar_srsp_valid),
      .xbar_srsp_core    (xbar_srsp_core),
      .xbar_srsp_opcode  (xbar_srsp_opcode),
      .xbar_srsp_addr    (xbar_srsp_addr),
      .xbar_srsp_stag    (xbar_srsp_stag),
      .xbar_srsp_txn     (xbar_srsp_txn),
      .xbar_srsp_last    (xbar_srsp_last),
      .xbar_srsp_data    (xbar_srsp_data),
      .wb_want           (wb_want),
      .wb_need_ack       (wb_need_ack),
      .pipe_wback_held   (pipe_wback_held),
      .arb_next_slot_v   (arb_next_slot_v),
      .arb_next_slot     (arb_next_slot),
      .arb_pick_slot     (arb_pick_slot),
      .xbar_req_valid    (xbar_req_valid),
      .arb_pick_valid    (arb_pick_valid),
      .arb_pick_srsp     (arb_pick_srsp),
      .wb_rd_opcode      (wb_rd_opcode),
      .wb_rd_line        (wb_rd_line),
      .wb_rd_stag        (wb_rd_stag),
      .wb_rd_txn         (wb_rd_txn),
      .pipe_p3_slot      (pipe_p3_slot),
      .pipe_p4_slot      (pipe_p4_slot),
      .pipe_p4_srsp_done (pipe_p4_srsp_done),
      .pipe_p4_srsp_retry(pipe_p4_srsp_retry),
      .wb_p4_data        (wb_p4_data)
  );

  // RESPONSE OUTPUT
  cl2_bank_rsp #(
      .BANKS(BANKS),
      .SETS (SETS)
  ) u_rsp (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_bank_id         (bank_id_q),
      .pipe_p2_early_resv  (pipe_p2_early_resv),
      .pipe_waypred_miss   (pipe_waypred_miss),
      .rsp_early_ok        (rsp_early_ok),
      .mshr_fwd_resv       (mshr_fwd_resv),
      .mshr_fwd_cancel     (mshr_fwd_cancel),
      .rsp_fwd_ok          (rsp_fwd_ok),
      .mshr_sfwd_resv      (mshr_sfwd_resv),
      .rsp_sfwd_ok         (rsp_sfwd_ok),
      .pipe_p4_rspd        (pipe_p4_rspd),
      .pipe_p4_rspd_early  (pipe_p4_rspd_early),
      .pipe_p4_rspd_lb     (pipe_p4_rspd_lb),
      .pipe_p4_rspd_lbsel  (pipe_p4_rspd_lbsel),
      .pipe_p4_rspd_err    (pipe_p4_rspd_err),
      .pipe_p4_rspd_dec    (pipe_p4_rspd_dec),
      .pipe_p4_rspd_ecc    (pipe_p4_rspd_ecc),
      .pipe_p4_rspd_watch  (pipe_p4_rspd_watch),
      .pipe_p4_rsp_opcode  (pipe_p4_rsp_opcode),
      .pipe_p4_rsp_txn     (pipe_p4_rsp_txn),
      .pipe_p4_rsp_ctag    (pipe_p4_rsp_ctag),
      .pipe_p4_rsp_dest    (pipe_p4_rsp_dest),
      .pipe_p4_rsp_crit    (pipe_p4_rsp_crit),
      .pipe_p4_mshr        (pipe_p4_mshr),
      .pipe_p4_line        (pipe_p4_line),
      .pipe_p4_rspc        (pipe_p4_rspc),
      .pipe_p4_rspc_status (pipe_p4_rspc_status),
      .pipe_p4_amo_resv    (pipe_p4_amo_resv),
      .mrg_amo_v           (mrg_amo_v),
      .mrg_amo_dest        (mrg_amo_dest),
      .mrg_amo_txn         (mrg_amo_txn),
      .mrg_amo_status      (mrg_amo_status),
      .mrg_amo_old         (mrg_amo_old),
      .mshr_fwd_go         (mshr_fwd_go),
      .mshr_fwd_port_go    (mshr_fwd_port_go),
      .mshr_fwd_data0      (mshr_fwd_data0),
      .mshr_fwd_data1      (mshr_fwd_data1),
      .mshr_fwd_dest       (mshr_fwd_dest),
      .mshr_fwd_txn        (mshr_fwd_txn),
      .mshr_fwd_tracker    (mshr_fwd_tracker),
      .mshr_fwd_crit       (mshr_fwd_crit),
      .mshr_fwd_opcode     (mshr_fwd_opcode),
      .dat_rd_valid        (dat_rd_valid),
      .dat_rd_line         (dat_rd_line),
      .dat_rd_corrected    (dat_rd_corrected),
      .dat_rd_uncorrectable(dat_rd_uncorrectable),
      .dat_rd_syndrome     (dat_rd_syndrome),
      .rsp_lb_re           (rsp_lb_re),
      .rsp_lb_rsel         (rsp_lb_rsel),
      .rsp_lb_raddr        (rsp_lb_raddr),
      .lba_rdata           (lba_rdata),
      .lbb_rdata           (lbb_rdata),
      .bank_rspd_valid     (bank_rspd_valid),
      .bank_rspd_dest      (bank_rspd_dest),
      .bank_rspd_opcode    (bank_rspd_opcode),
      .bank_rspd_status    (bank_rspd_status),
      .bank_rspd_txn       (bank_rspd_txn),
      .bank_rspd_ctag      (bank_rspd_ctag),
      .bank_rspd_half      (bank_rspd_half),
      .bank_rspd_last      (bank_rspd_last),
      .bank_rspd_data      (bank_rspd_data),
      .bank_rspc_valid     (bank_rspc_valid),
      .bank_rspc_dest      (bank_rspc_dest),
      .bank_rspc_opcode    (bank_rspc_opcode),
      .bank_rspc_status    (bank_rspc_status),
      .bank_rspc_txn       (bank_rspc_txn),
      .bank_rspc_ctag      (bank_rspc_ctag),
      .rsp_ecc_v           (rsp_ecc_v),
      .rsp_ecc_uncorr      (rsp_ecc_uncorr),
      .rsp_ecc_syndrome    (rsp_ecc_syndrome),
      .rsp_ecc_line        (rsp_ecc_line),
      .rsp_fix_v           (rsp_fix_v),
      .rsp_fix_line        (rsp_fix_line),
      .rsp_fix_core        (rsp_fix_core),
      .rsp_watch_v         (rsp_watch_v),
      .rsp_watch_line_flat (rsp_watch_line_flat),
      .rsp_busy            (rsp_busy)
  );

  // DATA ARRAY
  cl2_data_array #(
      .SETS   (SETS),
      .HAS_ECC(HAS_ECC)
  ) u_data (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pipe_dcmd_valid     (pipe_dcmd_valid),
      .pipe_dcmd_write     (pipe_dcmd_write),
      .pipe_dcmd_set       (pipe_dcmd_set),
      .pipe_dcmd_way       (pipe_dcmd_way),
      .pipe_dat_wdata      (pipe_dat_wdata),
      .vic_take_poison     (vic_take_poison),
      .dat_rd_valid        (dat_rd_valid),
      .dat_rd_line         (dat_rd_line),
      .dat_rd_corrected    (dat_rd_corrected),
      .dat_rd_uncorrectable(dat_rd_uncorrectable),
      .dat_rd_syndrome     (dat_rd_syndrome),
      .dat_rd_corr_word    (dat_rd_corr_word),
      .dat_rd_uncorr_word  (dat_rd_uncorr_word)
  );

  // MERGE PATH
  cl2_bank_mrg #(
      .HAS_ECC(HAS_ECC)
  ) u_mrg (
      .clk               (clk),
      .rst_n             (rst_n),
      .pipe_p0_alloc     (pipe_p0_alloc),
      .pipe_p0_alloc_mshr(pipe_p0_alloc_mshr),
      .xbar_req_addr     (xbar_req_addr),
      .xbar_req_amo_op   (xbar_req_amo_op),
      .xbar_req_amo_size (xbar_req_amo_size),
      .xbar_req_amo_data (xbar_req_amo_data),
      .xbar_req_wdata    (xbar_req_wdata),
      .xbar_req_wstrb    (xbar_req_wstrb),
      .pipe_p4_rmw       (pipe_p4_rmw),
      .pipe_p4_rmw_kind  (pipe_p4_rmw_kind),
      .pipe_p4_rmw_full  (pipe_p4_rmw_full),
      .pipe_p4_rmw_nodata(pipe_p4_rmw_nodata),
      .pipe_p4_mshr      (pipe_p4_mshr),
      .pipe_p4_line      (pipe_p4_line),
      .pipe_p4_rsp_dest  (pipe_p4_rsp_dest),
      .pipe_p4_rsp_txn   (pipe_p4_rsp_txn),
      .dat_rd_valid      (dat_rd_valid),
      .dat_rd_line       (dat_rd_line),
      .dat_rd_corr_word  (dat_rd_corr_word),
      .dat_rd_uncorr_word(dat_rd_uncorr_word),
      .dat_rd_syndrome   (dat_rd_syndrome),
      .mrg_lbb_we        (mrg_lbb_we),
      .mrg_lbb_waddr     (mrg_lbb_waddr),
      .mrg_lbb_wdata     (mrg_lbb_wdata),
      .mrg_lbb_busy      (mrg_lbb_busy),
      .mrg_done_v        (mrg_done_v),
      .mrg_done_mshr     (mrg_done_mshr),
      .mrg_done_write    (mrg_done_write),
      .mrg_amo_v         (mrg_amo_v),
      .mrg_amo_dest      (mrg_amo_dest),
      .mrg_amo_txn       (mrg_amo_txn),
      .mrg_amo_status    (mrg_amo_status),
      .mrg_amo_old       (mrg_amo_old),
      .mrg_ecc_v         (mrg_ecc_v),
      .mrg_ecc_uncorr    (mrg_ecc_uncorr),
      .mrg_ecc_syndrome  (mrg_ecc_syndrome),
      .mrg_ecc_line      (mrg_ecc_line)
  );

  // LINE BUFFER PORTS
  wire lba_re;
  wire [CL2_MSHR_W:0] lba_raddr;
  wire lbb_re;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CL2_MSHR_W:0] lbb_raddr;  // the half in bit 0 is kept in u_buffer
  /* verilator lint_on UNUSEDSIGNAL */
  wire lbb_we;
  wire [CL2_MSHR_W-1:0] lbb_waddr;
  wire [CL2_LINE_W-1:0] lbb_wdata;
  wire [CL2_BEAT_W-1:0] lbb_lo_rdata;
  wire [CL2_BEAT_W-1:0] lbb_hi_rdata;

  cl2_bank_buffer u_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .pipe_lb_re    (pipe_lb_re),
      .pipe_lb_rsel  (pipe_lb_rsel),
      .pipe_lb_raddr (pipe_lb_raddr),
      .rsp_lb_re     (rsp_lb_re),
      .rsp_lb_rsel   (rsp_lb_rsel),
      .rsp_lb_raddr  (rsp_lb_raddr),
      .lba_re        (lba_re),
      .lba_raddr     (lba_raddr),
      .pipe_lbb_we   (pipe_lbb_we),
      .pipe_lbb_waddr(pipe_lbb_waddr),
      .pipe_lbb_wdata(pipe_lbb_wdata),
      .mrg_lbb_we    (mrg_lbb_we),
      .mrg_lbb_waddr (mrg_lbb_waddr),
      .mrg_lbb_wdata (mrg_lbb_wdata),
      .lbb_re        (lbb_re),
      .lbb_raddr     (lbb_raddr),
      .lbb_we        (lbb_we),
      .lbb_waddr     (lbb_waddr),
      .lbb_wdata     (lbb_wdata),
      .lbb_lo_rdata  (lbb_lo_rdata),
      .lbb_hi_rdata  (lbb_hi_rdata),
      .lbb_rdata     (lbb_rdata)
  );

  // LINE BUFFER A, FILL BEATS

  cl2_ram_1r1w #(
      .DEPTH(CL2_MSHRS * 2),
      .WIDTH(CL2_BEAT_W)
  ) u_lba (
      .clk  (clk),
      .re   (lba_re),
      .raddr(lba_raddr),
      .rdata(lba_rdata),
      .we   (mshr_lba_we),
      .waddr(mshr_lba_waddr),
      .wdata(mshr_lba_wdata)
  );

  // LINE BUFFER B, MERGED AND SNOOPED LINES AND MERGE RESULTS
  // One row per MSHR in two halves, written a whole line at a time and read
  // a half at a time.
  cl2_ram_1r1w #(
      .DEPTH(CL2_MSHRS),
      .WIDTH(CL2_BEAT_W)
  ) u_lbb_lo (
      .clk  (clk),
      .re   (lbb_re),
      .raddr(lbb_raddr[CL2_MSHR_W:1]),
      .rdata(lbb_lo_rdata),
      .we   (lbb_we),
      .waddr(lbb_waddr),
      .wdata(lbb_wdata[CL2_BEAT_W-1:0])
  );

  cl2_ram_1r1w #(
      .DEPTH(CL2_MSHRS),
      .WIDTH(CL2_BEAT_W)
  ) u_lbb_hi (
      .clk  (clk),
      .re   (lbb_re),
      .raddr(lbb_raddr[CL2_MSHR_W:1]),
      .rdata(lbb_hi_rdata),
      .we   (lbb_we),
      .waddr(lbb_waddr),
      .wdata(lbb_wdata[CL2_LINE_W-1:CL2_BEAT_W])
  );

  // ERROR PORTS, PERFORMANCE EVENTS AND DEMAND MISSES
  wire array_evt_v;
  wire array_evt_uncorr;
  wire [CL2_SYNDROME_W-1:0] array_evt_syndrome;
  wire [CL2_LA_W-1:0] array_evt_line;
  wire aw_evt;
  wire snp_evt;
  wire grant_evt = pipe_p4_rspd;
  wire [CL2_MSHR_W-1:0] snp_data_mshr = pipe_p4_snp_close_idx[CL2_MSHR_W-1:0];
  wire snp_data_evt;

  cl2_bank_collect u_collect (
      .rsp_ecc_v            (rsp_ecc_v),
      .rsp_ecc_uncorr       (rsp_ecc_uncorr),
      .rsp_ecc_syndrome     (rsp_ecc_syndrome),
      .rsp_ecc_line         (rsp_ecc_line),
      .vic_ecc_v            (vic_ecc_v),
      .vic_ecc_uncorr       (vic_ecc_uncorr),
      .vic_ecc_syndrome     (vic_ecc_syndrome),
      .vic_ecc_line         (vic_ecc_line),
      .pipe_cap_ecc_v       (pipe_cap_ecc_v),
      .pipe_cap_ecc_uncorr  (pipe_cap_ecc_uncorr),
      .pipe_cap_ecc_syndrome(pipe_cap_ecc_syndrome),
      .pipe_cap_ecc_line    (pipe_cap_ecc_line),
      .mrg_ecc_v            (mrg_ecc_v),
      .mrg_ecc_uncorr       (mrg_ecc_uncorr),
      .mrg_ecc_syndrome     (mrg_ecc_syndrome),
      .mrg_ecc_line         (mrg_ecc_line),
      .array_evt_v          (array_evt_v),
      .array_evt_uncorr     (array_evt_uncorr),
      .array_evt_syndrome   (array_evt_syndrome),
      .array_evt_line       (array_evt_line),
      .bank_aw_valid        (bank_aw_valid),
      .axm_aw_ready         (axm_aw_ready),
      .bank_snp_valid       (bank_snp_valid),
      .bank_snp_core        (bank_snp_core),
      .xbar_snp_ready       (xbar_snp_ready),
      .pipe_p4_snp_close    (pipe_p4_snp_close),
      .pipe_p4_vic_upd_data (pipe_p4_vic_upd_data),
      .pipe_p4_snp_close_idx(pipe_p4_snp_close_idx),
      .aw_evt               (aw_evt),
      .snp_evt              (snp_evt),
      .snp_data_evt         (snp_data_evt)
  );

  cl2_bank_events #(
      .HAS_ECC(HAS_ECC)
  ) u_events (
      .clk               (clk),
      .rst_n             (rst_n),
      .evt_array_v       (array_evt_v),
      .evt_array_uncorr  (array_evt_uncorr),
      .evt_array_syndrome(array_evt_syndrome),
      .evt_array_line    (array_evt_line),
      .evt_vic_v         (vic_ram_ecc_v),
      .evt_vic_uncorr    (vic_ram_ecc_uncorr),
      .evt_vic_syndrome  (vic_ram_ecc_syndrome),
      .evt_vic_line      (vic_ram_ecc_line),
      .evt_fill_err      (mshr_fill_err),
      .evt_fill_err_line (mshr_fill_err_line),
      .evt_proto_err     (pipe_proto_err),
      .evt_proto_err_line(pipe_proto_err_line),
      .evt_lookup        (pipe_p4_lookup),
      .evt_lookup_src    (pipe_p4_src),
      .evt_lookup_hit    (pipe_p4_lookup_hit),
      .evt_lookup_line   (pipe_p4_line),
      .evt_evict         (pipe_p4_evict),
      .evt_dirty_wb      (aw_evt),
      .evt_snoop         (snp_evt),
      .evt_snp_data      (snp_data_evt),
      .evt_snp_mshr      (snp_data_mshr),
      .evt_grant_data    (grant_evt),
      .evt_sfwd          (pipe_p4_sfwd),
      .evt_grant_mshr    (pipe_p4_mshr),
      .evt_alloc         (pipe_p0_alloc),
      .evt_alloc_mshr    (pipe_p0_alloc_mshr),
      .evt_wp_right      (pipe_waypred_hit),
      .evt_wp_wrong      (pipe_waypred_miss),
      .evt_pf_issue      (pipe_pf_issue),
      .evt_pf_useful     (pipe_pf_useful),
      .evt_pf_first_hit  (pipe_pf_first_hit),
      .mshr_valid        (mshr_valid),
      .bank_err_valid    (bank_err_valid),
      .bank_err_type     (bank_err_type),
      .bank_err_line     (bank_err_line),
      .bank_err_syndrome (bank_err_syndrome),
      .bank_perf_event   (bank_perf_event),
      .bank_miss_valid   (bank_miss_valid),
      .bank_miss_core    (bank_miss_core),
      .bank_miss_line    (bank_miss_line),
      .bank_mshr_used    (bank_mshr_used)
  );

  // SCRUBBER AND MAINTENANCE PORT
  // The scrubber shares the port behind the sequencer. Without ECC there is
  // nothing to scrub, and the sequencer drives the port alone.
  wire scrub_take;
  wire [15:0] scrub_pass_count;

  generate
    if (HAS_ECC != 0) begin : g_scrub
      wire [15:0] pass_count;

      assign scrub_pass_count = pass_count;

      cl2_scrub #(
          .SETS      (SETS),
          .INTERVAL_W(24),
          .PASS_W    (16)
      ) u_scrub (
          .clk               (clk),
          .rst_n             (rst_n),
          .bank_init_done    (init_done),
          .ctl_scrub_interval(scrub_interval_q),
          .seq_req_valid     (mnt_req_valid),
          .seq_req_op        (mnt_req_op),
          .seq_req_line      (mnt_req_line),
          .seq_req_set       (mnt_req_set),
          .seq_req_way       (mnt_req_way),
          .scr_seq_take      (scrub_take),
          .mnt_req_valid     (mnt_valid),
          .mnt_req_op        (mnt_op),
          .mnt_req_line      (mnt_line),
          .mnt_req_set       (mnt_set),
          .mnt_req_way       (mnt_way),
          .bank_mnt_take     (mnt_take),
          .scr_pass_count    (pass_count)
      );
    end else begin : g_no_scrub
      assign scrub_pass_count = 16'd0;

      /* verilator lint_off UNUSEDSIGNAL */
      wire [23:0] interval_unused = scrub_interval_q;
      /* verilator lint_on UNUSEDSIGNAL */

      assign mnt_valid  = mnt_req_valid;
      assign mnt_op     = mnt_req_op;
      assign mnt_line   = mnt_req_line;
      assign mnt_set    = mnt_req_set;
      assign mnt_way    = mnt_req_way;
      assign scrub_take = mnt_take;
    end
  endgenerate

  // MAINTENANCE TAKE AND STATUS
  cl2_bank_status u_status (
      .clk               (clk),
      .rst_n             (rst_n),
      .arb_pick_valid    (arb_pick_valid),
      .arb_pick_mnt      (arb_pick_mnt),
      .mnt_take          (mnt_take),
      .scrub_pass_count  (scrub_pass_count),
      .bank_scrub_pass   (bank_scrub_pass),
      .pipe_p0_alloc     (pipe_p0_alloc),
      .pipe_p0_alloc_mshr(pipe_p0_alloc_mshr),
      .pipe_p4_vic_alloc (pipe_p4_vic_alloc),
      .pipe_p4_vic_idx   (pipe_p4_vic_idx),
      .pipe_p4_mnt_vic   (pipe_p4_mnt_vic),
      .pipe_p4_mshr      (pipe_p4_mshr),
      .pipe_p4_mnt_done  (pipe_p4_mnt_done),
      .pipe_vic_rd_idx   (pipe_vic_rd_idx),
      .vic_ecc_v         (vic_ecc_v),
      .vic_ecc_uncorr    (vic_ecc_uncorr),
      .vic_ram_ecc_v     (vic_ram_ecc_v),
      .vic_ram_ecc_uncorr(vic_ram_ecc_uncorr),
      .vic_ram_ecc_idx   (vic_ram_ecc_idx),
      .bank_mnt_done     (bank_mnt_done),
      .bank_mnt_status   (bank_mnt_status)
  );

  assign bank_mnt_take = scrub_take;

endmodule
