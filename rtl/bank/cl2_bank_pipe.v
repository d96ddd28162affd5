// Bank tag and directory pipeline, P0 issue to P4 decision.
module cl2_bank_pipe #(
    parameter integer BANKS   = 4,
    parameter integer SETS    = 512,
    parameter integer BANK_ID = 0
) (
    clk,
    rst_n,
    pipe_init_done,
    xbar_req_valid,
    xbar_req_src,
    xbar_req_opcode,
    xbar_req_addr,
    xbar_req_txn,
    arb_pick_valid,
    arb_pick_replay,
    arb_pick_send,
    arb_pick_install,
    arb_pick_srsp,
    arb_pick_mshr,
    arb_pick_slot,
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
    mshr_rd_dir,
    wb_rd_opcode,
    wb_rd_line,
    wb_rd_stag,
    wb_rd_txn,
    pipe_p4_slot,
    wb_p4_data,
    mshr_line_flat,
    mshr_valid,
    mshr_linked,
    mshr_tail,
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
    pipe_p3_early_resv,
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
    mshr_rd_vsrc,
    mshr_rd_victim,
    vic_takeable,
    vic_take_data,
    pipe_p4_wait_take,
    pipe_p4_take,
    pipe_p4_vic_claim,
    pipe_p4_vic_claim_idx,
    pipe_p4_vic_drop,
    pipe_p4_vic_drop_idx,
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
    pipe_p4_snp_unsend,
    pipe_p4_snp_close_idx,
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
    pipe_p4_rsp_opcode,
    pipe_p4_rsp_txn,
    pipe_p4_rsp_ctag,
    pipe_p4_rsp_dest,
    pipe_p4_rsp_crit,
    pipe_p4_rspc,
    pipe_p4_rspc_status,
    pipe_p4_release_slot,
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
    pipe_dat_valid,
    pipe_dat_write,
    pipe_dat_set,
    pipe_dat_way,
    pipe_dat_wdata,
    pipe_waypred_hit,
    pipe_waypred_miss,
    pipe_proto_err,
    pipe_proto_err_line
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

  // TAG INITIALIZATION
  output wire pipe_init_done;

  // NEW REQUEST AT P0
  input wire xbar_req_valid;
  input wire [CL2_SRC_W-1:0] xbar_req_src;
  input wire [CL2_REQ_OP_W-1:0] xbar_req_opcode;
  input wire [CL2_PA_W-1:0] xbar_req_addr;
  input wire [CL2_TXN_W-1:0] xbar_req_txn;

  // ARBITER PICK AT P0
  input wire arb_pick_valid;
  input wire arb_pick_replay;
  input wire arb_pick_send;
  input wire arb_pick_install;
  input wire arb_pick_srsp;
  input wire [CL2_MSHR_W-1:0] arb_pick_mshr;
  input wire [CL2_CORE_W-1:0] arb_pick_slot;
  output wire pipe_p0_drop;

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
  input wire [CL2_DIR_W-1:0] mshr_rd_dir;
  input wire [CL2_SRSP_OP_W-1:0] wb_rd_opcode;
  input wire [CL2_LA_W-1:0] wb_rd_line;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CL2_STAG_W-1:0] wb_rd_stag;  // bank field already routed by the crossbar
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CL2_TXN_W-1:0] wb_rd_txn;
  output wire [CL2_CORE_W-1:0] pipe_p4_slot;
  input wire [CL2_LINE_W-1:0] wb_p4_data;

  // MSHR AND VICTIM STATE FOR P3 AND P4
  input wire [CL2_MSHRS*CL2_LA_W-1:0] mshr_line_flat;
  input wire [CL2_MSHRS-1:0] mshr_valid;
  input wire [CL2_MSHRS-1:0] mshr_linked;
  input wire [CL2_MSHRS-1:0] mshr_tail;
  input wire [CL2_MSHRS-1:0] mshr_pin_v;
  input wire [CL2_MSHRS*CL2_WAY_W-1:0] mshr_pin_way_flat;
  input wire [CL2_MSHRS-1:0] mshr_miss;
  input wire [CL2_MSHRS-1:0] mshr_sent;
  input wire [CL2_MSHRS-1:0] mshr_installed;
  input wire [CL2_MSHRS-1:0] mshr_inpipe;
  input wire [CL2_MSHRS-1:0] mshr_ar_done;
  input wire [CL2_MSHRS-1:0] mshr_join_ok;
  input wire mshr_rd_vsrc;
  input wire [CL2_VICTIM_W-1:0] mshr_rd_victim;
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

  // PARTITION MASKS
  input wire [(CL2_NCORE+1)*CL2_WAYS-1:0] ctl_part_mask;
  input wire ctl_mask_write;

  // RESPONSE DATA PORT SCHEDULE
  input wire rsp_early_ok;
  output wire pipe_p3_early_resv;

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
  output wire pipe_p4_snp_unsend;
  output wire [CL2_STAG_IDX_W-1:0] pipe_p4_snp_close_idx;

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
  output wire [CL2_RSP_OP_W-1:0] pipe_p4_rsp_opcode;
  output wire [CL2_TXN_W-1:0] pipe_p4_rsp_txn;
  output wire [CL2_CTAG_W-1:0] pipe_p4_rsp_ctag;
  output wire [CL2_SRC_W-1:0] pipe_p4_rsp_dest;
  output wire pipe_p4_rsp_crit;
  output wire pipe_p4_rspc;
  output wire [CL2_STATUS_W-1:0] pipe_p4_rspc_status;
  output wire pipe_p4_release_slot;
  output wire [CL2_SRC_W-1:0] pipe_p4_release_dest;
  output wire [CL2_NCORE-1:0] pipe_wback_held;

  // LINE BUFFER READ AND WRITE FOR INSTALLS AND MERGES
  output wire pipe_lb_re;
  output wire pipe_lb_rsel;
  output wire [CL2_MSHR_W:0] pipe_lb_raddr;
  input wire [CL2_BEAT_W-1:0] lba_rdata;
  input wire [CL2_BEAT_W-1:0] lbb_rdata;
  output wire pipe_lbb_we;
  output wire [CL2_MSHR_W:0] pipe_lbb_waddr;
  output wire [CL2_BEAT_W-1:0] pipe_lbb_wdata;

  // DATA ARRAY COMMAND
  output wire pipe_dat_valid;
  output wire pipe_dat_write;
  output wire [CL2_SET_W-1:0] pipe_dat_set;
  output wire [CL2_WAY_W-1:0] pipe_dat_way;
  output wire [CL2_LINE_W-1:0] pipe_dat_wdata;

  // WAY PREDICTOR EVENTS
  output wire pipe_waypred_hit;
  output wire pipe_waypred_miss;

  // PROTOCOL ERROR
  output wire pipe_proto_err;
  output wire [CL2_LA_W-1:0] pipe_proto_err_line;

  localparam integer TAGE_W = CL2_TAG_W + 1;
  localparam integer TROW_W = CL2_WAYS * TAGE_W;
  localparam integer DROW_W = CL2_WAYS * CL2_DIR_W;
  localparam [CL2_STAG_IDX_W-1:0] VIC_BASE = CL2_MSHRS[CL2_STAG_IDX_W-1:0];
  localparam integer LAST_SET_I = SETS - 1;
  localparam [CL2_SET_W-1:0] LAST_SET = LAST_SET_I[CL2_SET_W-1:0];
  localparam [CL2_BANK_ID_W-1:0] MY_BANK = BANK_ID[CL2_BANK_ID_W-1:0];

  // TAG INITIALIZATION
  reg                 init_done_q;
  reg [CL2_SET_W-1:0] init_set_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      init_set_q  <= {CL2_SET_W{1'b0}};
    end else if (!init_done_q) begin
      init_set_q <= init_set_q + 1'b1;
      if (init_set_q == LAST_SET) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign pipe_init_done = init_done_q;

  // P0 OPERATION SELECT
  wire is_new_p0 = xbar_req_valid;
  wire is_pick_p0 = arb_pick_valid && !xbar_req_valid;
  assign pipe_p0_drop = arb_pick_valid && xbar_req_valid;

  wire                     v_p0 = is_new_p0 || is_pick_p0;
  wire                     req_p0 = is_new_p0 || (is_pick_p0 && arb_pick_replay);
  wire                     send_p0 = is_pick_p0 && arb_pick_send;
  wire                     inst_p0 = is_pick_p0 && arb_pick_install;
  wire                     srsp_p0 = is_pick_p0 && arb_pick_srsp;
  wire [   CL2_MSHR_W-1:0] mshr_p0 = is_new_p0 ? mshr_free_idx : arb_pick_mshr;
  wire [     CL2_LA_W-1:0] line_p0;
  wire                     crit_p0;
  wire [ CL2_REQ_OP_W-1:0] opcode_p0;
  wire [    CL2_SRC_W-1:0] src_p0;
  wire [    CL2_TXN_W-1:0] txn_p0;
  wire [CL2_TRACKER_W-1:0] trk_p0;

  assign line_p0 = is_new_p0 ? xbar_req_addr[CL2_PA_W-1:CL2_OFFSET_W] :
      srsp_p0 ? wb_rd_line : mshr_rd_line;
  assign crit_p0 = is_new_p0 ? xbar_req_addr[CL2_OFFSET_W-1] : mshr_rd_crit;
  assign opcode_p0 = is_new_p0 ? xbar_req_opcode : mshr_rd_opcode;
  assign src_p0 = is_new_p0 ? xbar_req_src : srsp_p0 ? {1'b0, arb_pick_slot} : mshr_rd_src;
  assign txn_p0 = is_new_p0 ? xbar_req_txn : srsp_p0 ? wb_rd_txn : mshr_rd_txn;
  assign trk_p0 = is_new_p0 ? trk_free_idx : mshr_rd_tracker;

  wire [CL2_SET_W-1:0] set_p0 = cl2_set_of(line_p0);
  wire srsp_data_p0 = (wb_rd_opcode == CL2_SRSP_WRITEBACK) ||
      (wb_rd_opcode == CL2_SRSP_INV_DATA) || (wb_rd_opcode == CL2_SRSP_SHARED_DATA);
  wire may_write_p0 = (inst_p0 && !mshr_rd_fill_err) || (srsp_p0 && srsp_data_p0);

  assign pipe_p0_alloc         = is_new_p0;
  assign pipe_p0_alloc_mshr    = mshr_free_idx;
  assign pipe_p0_alloc_trk     = is_new_p0 && (xbar_req_src < CL2_SRC_IO);
  assign pipe_p0_alloc_trk_idx = trk_free_idx;
  assign pipe_p0_line          = line_p0;
  assign pipe_p0_crit          = crit_p0;
  assign pipe_p0_opcode        = opcode_p0;
  assign pipe_p0_src           = src_p0;
  assign pipe_p0_txn           = txn_p0;

  // STAGE REGISTERS
  reg v_p1, v_p2, v_p3, v_p4;
  reg req_p1, req_p2, req_p3, req_p4;
  reg new_p1, new_p2, new_p3, new_p4;
  reg send_p1, send_p2, send_p3, send_p4;
  reg inst_p1, inst_p2, inst_p3, inst_p4;
  reg srsp_p1, srsp_p2, srsp_p3, srsp_p4;
  reg mayw_p1, mayw_p2, mayw_p3, mayw_p4;
  reg [CL2_MSHR_W-1:0] mshr_p1, mshr_p2, mshr_p3, mshr_p4;
  reg [CL2_LA_W-1:0] line_p1, line_p2, line_p3, line_p4;
  reg crit_p1, crit_p2, crit_p3, crit_p4;
  reg [CL2_REQ_OP_W-1:0] opcode_p1, opcode_p2, opcode_p3, opcode_p4;
  reg [CL2_SRC_W-1:0] src_p1, src_p2, src_p3, src_p4;
  reg [CL2_TXN_W-1:0] txn_p1, txn_p2, txn_p3, txn_p4;
  reg [CL2_TRACKER_W-1:0] trk_p1, trk_p2, trk_p3, trk_p4;
  reg [CL2_WAY_W-1:0] way_p1, way_p2, way_p3, way_p4;
  reg lbsel_p1, lbsel_p2, lbsel_p3, lbsel_p4;
  reg ferr_p1, ferr_p2, ferr_p3, ferr_p4;
  reg [CL2_DIR_W-1:0] dfin_p1, dfin_p2, dfin_p3, dfin_p4;
  reg vsrc_p1, vsrc_p2, vsrc_p3, vsrc_p4;
  reg [CL2_VICTIM_W-1:0] vidx_p1, vidx_p2, vidx_p3, vidx_p4;
  reg [CL2_SRSP_OP_W-1:0] sop_p1, sop_p2, sop_p3, sop_p4;
  reg [CL2_STAG_IDX_W-1:0] stag_p1, stag_p2, stag_p3, stag_p4;  // bank field dropped
  reg [CL2_WAY_W-1:0] pred_p1, pred_p2, pred_p3;
  reg                     early_p4;
  reg     [CL2_WAY_W-1:0] early_way_p4;
  reg                     ar_p4;

  wire    [CL2_SET_W-1:0] set_p1 = cl2_set_of(line_p1);
  wire    [CL2_SET_W-1:0] set_p2 = cl2_set_of(line_p2);
  wire    [CL2_SET_W-1:0] set_p3 = cl2_set_of(line_p3);
  wire    [CL2_SET_W-1:0] set_p4 = cl2_set_of(line_p4);
  wire    [CL2_TAG_W-1:0] tag_p3 = cl2_tag_of(line_p3);
  wire    [CL2_TAG_W-1:0] tag_p4 = cl2_tag_of(line_p4);

  // WAY PREDICTOR
  reg     [CL2_WAY_W-1:0] mru_q                        [0:SETS-1];
  wire                    mru_we;
  wire    [CL2_WAY_W-1:0] mru_wway;
  integer                 s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < SETS; s = s + 1) begin
        mru_q[s] <= {CL2_WAY_W{1'b0}};
      end
    end else if (mru_we) begin
      mru_q[set_p4] <= mru_wway;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_p1 <= 1'b0;
      v_p2 <= 1'b0;
      v_p3 <= 1'b0;
      v_p4 <= 1'b0;
    end else begin
      v_p1 <= v_p0;
      v_p2 <= v_p1;
      v_p3 <= v_p2;
      v_p4 <= v_p3;
    end
  end

  always @(posedge clk) begin
    req_p1    <= req_p0;
    new_p1    <= is_new_p0;
    send_p1   <= send_p0;
    inst_p1   <= inst_p0;
    srsp_p1   <= srsp_p0;
    mayw_p1   <= v_p0 && may_write_p0;
    mshr_p1   <= mshr_p0;
    line_p1   <= line_p0;
    crit_p1   <= crit_p0;
    opcode_p1 <= opcode_p0;
    src_p1    <= src_p0;
    txn_p1    <= txn_p0;
    trk_p1    <= trk_p0;
    way_p1    <= mshr_rd_way;
    lbsel_p1  <= mshr_rd_lbsel;
    ferr_p1   <= mshr_rd_fill_err;
    dfin_p1   <= mshr_rd_dir;
    vsrc_p1   <= mshr_rd_vsrc;
    vidx_p1   <= mshr_rd_victim;
    sop_p1    <= wb_rd_opcode;
    stag_p1   <= wb_rd_stag[CL2_STAG_IDX_W-1:0];
    pred_p1   <= mru_q[set_p0];

    req_p2    <= req_p1;
    new_p2    <= new_p1;
    send_p2   <= send_p1;
    inst_p2   <= inst_p1;
    srsp_p2   <= srsp_p1;
    mayw_p2   <= mayw_p1;
    mshr_p2   <= mshr_p1;
    line_p2   <= line_p1;
    crit_p2   <= crit_p1;
    opcode_p2 <= opcode_p1;
    src_p2    <= src_p1;
    txn_p2    <= txn_p1;
    trk_p2    <= trk_p1;
    way_p2    <= way_p1;
    lbsel_p2  <= lbsel_p1;
    ferr_p2   <= ferr_p1;
    dfin_p2   <= dfin_p1;
    vsrc_p2   <= vsrc_p1;
    vidx_p2   <= vidx_p1;
    sop_p2    <= sop_p1;
    stag_p2   <= stag_p1;
    pred_p2   <= pred_p1;

    req_p3    <= req_p2;
    new_p3    <= new_p2;
    send_p3   <= send_p2;
    inst_p3   <= inst_p2;
    srsp_p3   <= srsp_p2;
    mayw_p3   <= mayw_p2;
    mshr_p3   <= mshr_p2;
    line_p3   <= line_p2;
    crit_p3   <= crit_p2;
    opcode_p3 <= opcode_p2;
    src_p3    <= src_p2;
    txn_p3    <= txn_p2;
    trk_p3    <= trk_p2;
    way_p3    <= way_p2;
    lbsel_p3  <= lbsel_p2;
    ferr_p3   <= ferr_p2;
    dfin_p3   <= dfin_p2;
    vsrc_p3   <= vsrc_p2;
    vidx_p3   <= vidx_p2;
    sop_p3    <= sop_p2;
    stag_p3   <= stag_p2;
    pred_p3   <= pred_p2;

    req_p4    <= req_p3;
    new_p4    <= new_p3;
    send_p4   <= send_p3;
    inst_p4   <= inst_p3;
    srsp_p4   <= srsp_p3;
    mayw_p4   <= mayw_p3;
    mshr_p4   <= mshr_p3;
    line_p4   <= line_p3;
    crit_p4   <= crit_p3;
    opcode_p4 <= opcode_p3;
    src_p4    <= src_p3;
    txn_p4    <= txn_p3;
    trk_p4    <= trk_p3;
    way_p4    <= way_p3;
    lbsel_p4  <= lbsel_p3;
    ferr_p4   <= ferr_p3;
    dfin_p4   <= dfin_p3;
    vsrc_p4   <= vsrc_p3;
    vidx_p4   <= vidx_p3;
    sop_p4    <= sop_p3;
    stag_p4   <= stag_p3;
  end

  // ARRAY WRITES AT P4
  // Every tag, directory and pLRU write happens at P4, so P4 is the single
  // point where operations take effect in issue order.
  wire                  tag_we_p4;
  wire                  dir_we_p4;
  wire [    DROW_W-1:0] dir_wrow_p4;
  wire                  plru_we_p4;
  wire [CL2_PLRU_W-1:0] plru_wrow_p4;

  // Installs write one way, known at issue. Younger operations of the set
  // patch that way into their rows instead of taking the whole row.
  wire [    TAGE_W-1:0] tag_went_p4 = {!ferr_p4, tag_p4};

  // TAG, DIRECTORY AND PLRU ROWS
  wire [    TROW_W-1:0] trow_cmp_p3;
  wire [    TROW_W-1:0] trow_p4;
  wire [    DROW_W-1:0] drow_p4;
  wire [CL2_PLRU_W-1:0] prow_p4;

  cl2_bank_rows #(
      .BANKS(BANKS),
      .SETS (SETS)
  ) u_rows (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_done   (init_done_q),
      .init_set    (init_set_q),
      .v_p0        (v_p0),
      .set_p0      (set_p0),
      .set_p1      (set_p1),
      .set_p2      (set_p2),
      .set_p3      (set_p3),
      .set_p4      (set_p4),
      .tag_we_p4   (tag_we_p4),
      .tag_way_p4  (way_p4),
      .tag_entry_p4(tag_went_p4),
      .dir_we_p4   (dir_we_p4),
      .dir_wrow_p4 (dir_wrow_p4),
      .plru_we_p4  (plru_we_p4),
      .plru_wrow_p4(plru_wrow_p4),
      .trow_cmp_p3 (trow_cmp_p3),
      .trow_p4     (trow_p4),
      .drow_p4     (drow_p4),
      .prow_p4     (prow_p4)
  );

  // P3 TAG COMPARE
  reg     [CL2_WAYS-1:0] hit_vec_p3;
  reg     [CL2_WAYS-1:0] hit_vec_p4;
  integer                w;

  always @(*) begin
    for (w = 0; w < CL2_WAYS; w = w + 1) begin
      hit_vec_p3[w] = trow_cmp_p3[w*TAGE_W+CL2_TAG_W] &&
          (trow_cmp_p3[w*TAGE_W+:CL2_TAG_W] == tag_p3);
    end
  end

  // P3 ADDRESS MATCH AGAINST MSHRS AND VICTIMS
  reg     [  CL2_MSHRS-1:0] line_match_p3;
  reg     [  CL2_MSHRS-1:0] set_match_p3;
  reg     [CL2_VICTIMS-1:0] vic_match_p3;
  reg     [  CL2_MSHRS-1:0] line_match_p4;
  reg     [  CL2_MSHRS-1:0] set_match_p4;
  reg     [CL2_VICTIMS-1:0] vic_match_p4;
  integer                   m;

  always @(*) begin
    for (m = 0; m < CL2_MSHRS; m = m + 1) begin
      line_match_p3[m] = mshr_valid[m] && (srsp_p3 || (m[CL2_MSHR_W-1:0] != mshr_p3)) &&
          (mshr_line_flat[m*CL2_LA_W+:CL2_LA_W] == line_p3);
      set_match_p3[m] = mshr_valid[m] && (srsp_p3 || (m[CL2_MSHR_W-1:0] != mshr_p3)) &&
          (cl2_set_of(mshr_line_flat[m*CL2_LA_W+:CL2_LA_W]) == set_p3);
    end
    for (m = 0; m < CL2_VICTIMS; m = m + 1) begin
      vic_match_p3[m] = vic_valid[m] && (vic_line_flat[m*CL2_LA_W+:CL2_LA_W] == line_p3);
    end
  end

  // P3 AXI READ LAUNCH
  // Launched only when nothing else can own the line. Otherwise P4 defers
  // the read to the MSHR file, which sends it when the register frees.
  wire miss_p3 = !(|hit_vec_p3);
  wire p4_may_alloc = v_p4 && req_p4 && (set_p4 == set_p3);
  wire       ar_ok_p3 = v_p3 && req_p3 && (opcode_p3 != CL2_REQ_AMO) && miss_p3 &&
      !mshr_ar_done[mshr_p3] && !(new_p3 && |line_match_p3) && !(|vic_match_p3) &&
      !p4_may_alloc && init_done_q;

  assign pipe_p3_ar      = ar_ok_p3 && mshr_ar_free;
  assign pipe_p3_ar_mshr = mshr_p3;
  assign pipe_p3_ar_line = line_p3;
  assign pipe_p3_ar_half = crit_p3;

  // P3 EARLY READ OF THE PREDICTED WAY
  // Only into a cycle where the W slot at P4 leaves the array idle and the
  // response port is free, so a wrong guess costs nothing.
  wire early_p3 = v_p3 && req_p3 && (opcode_p3 != CL2_REQ_AMO) &&
      !(v_p4 && mayw_p4) && rsp_early_ok && !miss_p3;

  assign pipe_p3_early_resv = early_p3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_p4 <= 1'b0;
      ar_p4    <= 1'b0;
    end else begin
      early_p4 <= early_p3;
      ar_p4    <= pipe_p3_ar;
    end
  end

  always @(posedge clk) begin
    early_way_p4  <= pred_p3;
    hit_vec_p4    <= hit_vec_p3;
    line_match_p4 <= line_match_p3;
    set_match_p4  <= set_match_p3;
    vic_match_p4  <= vic_match_p3;
  end

  // P4 STATE FROM THE TABLES
  reg  [   CL2_WAY_W-1:0] hit_way_p4;
  reg  [    CL2_WAYS-1:0] pins_p4;
  reg  [  CL2_MSHR_W-1:0] tail_p4;
  reg  [  CL2_MSHR_W-1:0] merge_mshr_p4;
  reg                     merge_hit_p4;
  reg  [CL2_VICTIM_W-1:0] vic_hit_idx_p4;

  // Victim allocated by the operation just ahead, not yet in the P3 match.
  reg                     valloc_prev_q;
  reg  [    CL2_LA_W-1:0] valloc_line_prev_q;
  reg  [CL2_VICTIM_W-1:0] valloc_idx_prev_q;

  wire [   CL2_MSHRS-1:0] linked_p4 = line_match_p4 & mshr_linked;
  wire                    busy_p4 = |linked_p4;
  wire [ CL2_VICTIMS-1:0] vic_live_p4 = vic_match_p4 & vic_valid;
  wire                    vfix_p4 = valloc_prev_q && (valloc_line_prev_q == line_p4);
  wire                    vic_hit_p4 = |vic_live_p4 || vfix_p4;
  wire [   CL2_MSHRS-1:0] merge_vec_p4 = line_match_p4 & mshr_miss & mshr_sent & ~mshr_installed;
  wire [   CL2_MSHRS-1:0] snooper_vec_p4 = line_match_p4 & mshr_linked & mshr_pin_v & ~mshr_miss;
  reg  [  CL2_MSHR_W-1:0] snooper_p4;
  reg                     snooper_hit_p4;

  always @(*) begin
    hit_way_p4 = {CL2_WAY_W{1'b0}};
    for (w = 0; w < CL2_WAYS; w = w + 1) begin
      if (hit_vec_p4[w]) begin
        hit_way_p4 = w[CL2_WAY_W-1:0];
      end
    end
    pins_p4 = {CL2_WAYS{1'b0}};
    tail_p4 = {CL2_MSHR_W{1'b0}};
    merge_mshr_p4 = {CL2_MSHR_W{1'b0}};
    merge_hit_p4 = 1'b0;
    snooper_p4 = {CL2_MSHR_W{1'b0}};
    snooper_hit_p4 = 1'b0;
    for (m = 0; m < CL2_MSHRS; m = m + 1) begin
      if (set_match_p4[m] && mshr_pin_v[m]) begin
        pins_p4[mshr_pin_way_flat[m*CL2_WAY_W+:CL2_WAY_W]] = 1'b1;
      end
      if (linked_p4[m] && mshr_tail[m]) begin
        tail_p4 = m[CL2_MSHR_W-1:0];
      end
      if (snooper_vec_p4[m]) begin
        snooper_p4     = m[CL2_MSHR_W-1:0];
        snooper_hit_p4 = 1'b1;
      end
      if (merge_vec_p4[m]) begin
        merge_mshr_p4 = m[CL2_MSHR_W-1:0];
        merge_hit_p4  = 1'b1;
      end
    end
    vic_hit_idx_p4 = valloc_idx_prev_q;
    for (m = 0; m < CL2_VICTIMS; m = m + 1) begin
      if (vic_live_p4[m]) begin
        vic_hit_idx_p4 = m[CL2_VICTIM_W-1:0];
      end
    end
  end

  wire hit_p4 = |hit_vec_p4;
  wire [CL2_DIR_W-1:0] hdir_p4 = drow_p4[hit_way_p4*CL2_DIR_W+:CL2_DIR_W];

  // P4 DIRECTORY DECISION FOR REQUESTS
  wire [CL2_CORE_W-1:0] core_p4 = src_p4[CL2_CORE_W-1:0];
  wire [CL2_NCORE-1:0] self_bit_p4 = {{(CL2_NCORE - 1) {1'b0}}, 1'b1} << core_p4;
  wire [CL2_NCORE-1:0] sharers_p4 = hdir_p4[CL2_DIR_SHARER_LSB+:CL2_NCORE];
  wire owner_v_p4 = hdir_p4[CL2_DIR_OWNER_V];
  wire [CL2_CORE_W-1:0] owner_p4 = hdir_p4[CL2_DIR_OWNER_LSB+:CL2_CORE_W];
  wire [CL2_NCORE-1:0] owner_bit_p4 = owner_v_p4 ?
      ({{(CL2_NCORE - 1) {1'b0}}, 1'b1} << owner_p4) : {CL2_NCORE{1'b0}};
  wire [CL2_NCORE-1:0] others_p4 = (sharers_p4 | owner_bit_p4) & ~self_bit_p4;
  wire other_owner_p4 = owner_v_p4 && (owner_p4 != core_p4);
  wire self_holds_p4 = |((sharers_p4 | owner_bit_p4) & self_bit_p4);
  wire dirty_p4 = hdir_p4[CL2_DIR_DIRTY];

  wire op_rs_p4 = (opcode_p4 == CL2_REQ_READ_SHARED);
  wire op_cu_p4 = (opcode_p4 == CL2_REQ_CLEAN_UNIQUE);
  wire op_amo_p4 = (opcode_p4 == CL2_REQ_AMO);
  wire upgrade_p4 = op_cu_p4 && self_holds_p4;
  wire need_snoop_p4 = op_rs_p4 ? other_owner_p4 : |others_p4;
  wire give_shared_p4 = op_rs_p4 && |others_p4;

  function [CL2_DIR_W-1:0] dir_owner;
    input dirty;
    input [CL2_CORE_W-1:0] core;
    begin
      dir_owner = {CL2_DIR_W{1'b0}};
      dir_owner[CL2_DIR_DIRTY] = dirty;
      dir_owner[CL2_DIR_OWNER_V] = 1'b1;
      dir_owner[CL2_DIR_OWNER_LSB+:CL2_CORE_W] = core;
    end
  endfunction

  // A line taken from a victim entry installs dirty with no L1 copy.
  wire [CL2_DIR_W-1:0] taken_dir = {{(CL2_DIR_W - 1) {1'b0}}, 1'b1} << CL2_DIR_DIRTY;

  wire [CL2_DIR_W-1:0] grant_dir_p4 = give_shared_p4 ?
      (hdir_p4 | ({{(CL2_DIR_W - CL2_NCORE) {1'b0}}, self_bit_p4} << CL2_DIR_SHARER_LSB)) :
      dir_owner(
      dirty_p4, core_p4
  );

  // P4 VICTIM CHOICE FOR MISSES
  wire [CL2_WAYS-1:0] mask_raw_p4 = ctl_part_mask[core_p4*CL2_WAYS+:CL2_WAYS];
  wire [CL2_WAYS-1:0] mask_p4 = (mask_raw_p4 == {CL2_WAYS{1'b0}}) ? {CL2_WAYS{1'b1}} : mask_raw_p4;
  reg [CL2_WAYS-1:0] invalid_p4;

  always @(*) begin
    for (w = 0; w < CL2_WAYS; w = w + 1) begin
      invalid_p4[w] = !trow_p4[w*TAGE_W+CL2_TAG_W];
    end
  end

  wire [ CL2_WAY_W-1:0] vway_p4;
  wire                  vfound_p4;
  wire [CL2_PLRU_W-1:0] plru_touched_p4;
  wire [ CL2_WAY_W-1:0] touch_way_p4;

  cl2_plru u_plru (
      .plru_bits     (prow_p4),
      .plru_allowed  (mask_p4 & ~pins_p4),
      .plru_invalid  (invalid_p4),
      .plru_touch_way(touch_way_p4),
      .plru_victim   (vway_p4),
      .plru_found    (vfound_p4),
      .plru_updated  (plru_touched_p4)
  );

  wire [TAGE_W-1:0] vent_p4 = trow_p4[vway_p4*TAGE_W+:TAGE_W];
  wire vvalid_p4 = vent_p4[CL2_TAG_W];
  wire [CL2_DIR_W-1:0] vdir_p4 = drow_p4[vway_p4*CL2_DIR_W+:CL2_DIR_W];
  wire [CL2_NCORE-1:0] vowner_bit_p4 = vdir_p4[CL2_DIR_OWNER_V] ?
      ({{(CL2_NCORE - 1) {1'b0}}, 1'b1} << vdir_p4[CL2_DIR_OWNER_LSB+:CL2_CORE_W]) :
      {CL2_NCORE{1'b0}};
  wire [CL2_NCORE-1:0] vholders_p4 = vdir_p4[CL2_DIR_SHARER_LSB+:CL2_NCORE] | vowner_bit_p4;
  wire [CL2_LA_W-1:0] vline_p4 = cl2_line_of(MY_BANK, set_p4, vent_p4[CL2_TAG_W-1:0]);

  // Way waits are retried at once if a wake-up event lands in this cycle.
  wire wake_now_p4 = vic_retire || ctl_mask_write;

  // P4 REQUEST OUTCOME
  wire rq_p4 = v_p4 && req_p4;
  wire rq_amo_p4 = rq_p4 && op_amo_p4;
  wire rq_behind_p4 = rq_p4 && !op_amo_p4 && new_p4 && busy_p4;
  wire rq_join_p4 = rq_behind_p4 && op_rs_p4 && (src_p4 < CL2_SRC_IO) && mshr_join_ok[tail_p4];
  wire rq_chain_p4 = rq_behind_p4 && !rq_join_p4;
  // A victim entry whose line is no longer in the tags hands its dirty data
  // to the miss once its back-invalidation is over. While the evicting miss
  // has not installed, the old tag still hits on its pinned way, so the miss
  // waits for that pin to go and never puts the line into a second way.
  wire vic_take_p4 = vic_hit_p4 && !vfix_p4 && !hit_p4 && vic_takeable[vic_hit_idx_p4];
  wire rq_vic_p4 = rq_p4 && !op_amo_p4 && !(new_p4 && busy_p4) && vic_hit_p4 && !vic_take_p4;
  wire rq_go_p4 = rq_p4 && !op_amo_p4 && !(new_p4 && busy_p4) && (!vic_hit_p4 || vic_take_p4);
  wire rq_blocked_p4 = rq_go_p4 && hit_p4 && pins_p4[hit_way_p4];
  wire rq_hit_p4 = rq_go_p4 && hit_p4 && !pins_p4[hit_way_p4];
  wire rq_snoop_p4 = rq_hit_p4 && need_snoop_p4;
  wire rq_grant_p4 = rq_hit_p4 && !need_snoop_p4;
  wire rq_upgrade_p4 = rq_grant_p4 && upgrade_p4;
  wire rq_data_p4 = rq_grant_p4 && !upgrade_p4;
  wire rq_miss_p4 = rq_go_p4 && !hit_p4;
  wire rq_noway_p4 = rq_miss_p4 && (!vfound_p4 || (vvalid_p4 && !vic_any_free));
  wire rq_alloc_p4 = rq_miss_p4 && !rq_noway_p4;
  wire rq_evict_p4 = rq_alloc_p4 && vvalid_p4;
  wire rq_take_p4 = rq_alloc_p4 && vic_take_p4;
  wire rq_waitway_p4 = (rq_blocked_p4 || rq_noway_p4) && !wake_now_p4;
  wire rq_vwait_p4 = rq_vic_p4 && !vic_retire;
  wire early_use_p4 = rq_data_p4 && early_p4 && (early_way_p4 == hit_way_p4);

  // P4 INSTALL AND SEND
  wire in_p4 = v_p4 && inst_p4;
  wire sd_p4 = v_p4 && send_p4;

  // P4 SNOOP RESPONSE, WRITEBACK AND EVICT
  wire sr_p4 = v_p4 && srsp_p4;
  wire sr_snp_p4 = sr_p4 && (sop_p4 < CL2_SRSP_WRITEBACK);
  wire sr_wbe_p4 = sr_p4 && !(sop_p4 < CL2_SRSP_WRITEBACK);
  wire sr_data_p4 = (sop_p4 == CL2_SRSP_WRITEBACK) || (sop_p4 == CL2_SRSP_INV_DATA) ||
      (sop_p4 == CL2_SRSP_SHARED_DATA);
  wire sr_to_s_p4 = (sop_p4 == CL2_SRSP_SHARED) || (sop_p4 == CL2_SRSP_SHARED_DATA);
  wire [CL2_STAG_IDX_W-1:0] sidx_p4 = stag_p4;
  wire sr_vsnp_p4 = sr_snp_p4 && (sidx_p4 >= VIC_BASE);
  wire sr_msnp_p4 = sr_snp_p4 && (sidx_p4 < VIC_BASE);
  wire [CL2_VICTIM_W-1:0] svic_p4 = sidx_p4[CL2_VICTIM_W-1:0];
  wire sr_wb_vic_p4 = sr_wbe_p4 && vic_hit_p4;
  wire sr_wb_merge_p4 = sr_wbe_p4 && !vic_hit_p4 && merge_hit_p4;
  wire sr_retry_p4 = sr_wb_merge_p4 && mshr_inpipe[merge_mshr_p4];
  wire sr_wb_tag_p4 = sr_wbe_p4 && !vic_hit_p4 && !merge_hit_p4;
  wire self_owner_p4 = owner_v_p4 && (owner_p4 == core_p4);
  wire sr_holder_p4 = hit_p4 && self_holds_p4;
  wire sr_wb_write_p4 = sr_wb_tag_p4 && hit_p4 && self_owner_p4 && (sop_p4 == CL2_SRSP_WRITEBACK);
  wire sr_msnp_write_p4 = sr_msnp_p4 && hit_p4 && sr_data_p4;
  wire sr_proto_p4 = sr_wb_tag_p4 && (!sr_holder_p4 ||
      ((sop_p4 == CL2_SRSP_WRITEBACK) && !self_owner_p4));

  // Directory after a holder leaves or drops to shared.
  wire [CL2_DIR_W-1:0] leave_dir_p4;
  assign leave_dir_p4[CL2_DIR_SHARER_LSB+:CL2_NCORE] = (sharers_p4 & ~self_bit_p4) |
      ((sr_snp_p4 && sr_to_s_p4 && self_holds_p4) ? self_bit_p4 : {CL2_NCORE{1'b0}});
  assign leave_dir_p4[CL2_DIR_OWNER_V] = owner_v_p4 && !self_owner_p4;
  assign leave_dir_p4[CL2_DIR_OWNER_LSB+:CL2_CORE_W] = owner_p4;
  assign leave_dir_p4[CL2_DIR_DIRTY] = dirty_p4 || sr_wb_write_p4 || sr_msnp_write_p4;

  // TAG, DIRECTORY AND PLRU WRITE DATA
  function [DROW_W-1:0] put_dir;
    input [DROW_W-1:0] row;
    input [CL2_WAY_W-1:0] way;
    input [CL2_DIR_W-1:0] entry;
    reg [DROW_W-1:0] result;
    begin
      result                           = row;
      result[way*CL2_DIR_W+:CL2_DIR_W] = entry;
      put_dir                          = result;
    end
  endfunction

  wire sr_dir_p4 = (sr_msnp_p4 && hit_p4) || (sr_wb_tag_p4 && sr_holder_p4);

  assign tag_we_p4 = in_p4;
  assign dir_we_p4 = in_p4 || rq_grant_p4 || sr_dir_p4;
  assign dir_wrow_p4 = in_p4 ? put_dir(
      drow_p4, way_p4, ferr_p4 ? {CL2_DIR_W{1'b0}} : dfin_p4
  ) : rq_grant_p4 ? put_dir(
      drow_p4, hit_way_p4, grant_dir_p4
  ) : put_dir(
      drow_p4, hit_way_p4, leave_dir_p4
  );
  assign touch_way_p4 = in_p4 ? way_p4 : hit_way_p4;
  assign plru_we_p4 = (in_p4 && !ferr_p4) || rq_grant_p4;
  assign plru_wrow_p4 = plru_touched_p4;
  assign mru_we = plru_we_p4;
  assign mru_wway = touch_way_p4;

  // INSTALL LINE BUFFER READS
  // Half 0 is read in P1 and held, half 1 is read in P2, so both are at hand
  // for the array write in P4.
  reg [CL2_BEAT_W-1:0] lb_half0_p4;

  assign pipe_lb_re    = (v_p1 && inst_p1) || (v_p2 && inst_p2);
  assign pipe_lb_rsel  = (v_p1 && inst_p1) ? lbsel_p1 : lbsel_p2;
  assign pipe_lb_raddr = (v_p1 && inst_p1) ? {mshr_p1, 1'b0} : {mshr_p2, 1'b1};

  always @(posedge clk) begin
    lb_half0_p4 <= lbsel_p3 ? lbb_rdata : lba_rdata;
  end

  wire [CL2_BEAT_W-1:0] lb_half1_p4 = lbsel_p4 ? lbb_rdata : lba_rdata;

  // DATA ARRAY COMMAND
  wire dat_read_p4 = (rq_data_p4 && !early_use_p4) || rq_evict_p4;
  wire dat_write_p4 = (in_p4 && !ferr_p4) || sr_wb_write_p4 || sr_msnp_write_p4;

  assign pipe_dat_valid = dat_read_p4 || dat_write_p4 || early_p3;
  assign pipe_dat_write = dat_write_p4;
  assign pipe_dat_set = (dat_read_p4 || dat_write_p4) ? set_p4 : set_p3;
  assign pipe_dat_way   = !(dat_read_p4 || dat_write_p4) ? pred_p3 : in_p4 ? way_p4 :
      rq_evict_p4 ? vway_p4 : hit_way_p4;
  assign pipe_dat_wdata = !in_p4 ? wb_p4_data : vsrc_p4 ? vic_take_data :
      {lb_half1_p4, lb_half0_p4};

  // VICTIM DATA CAPTURE, ALIGNED WITH THE ARRAY READ
  reg [3:0] vrd_v_q;
  reg [CL2_VICTIM_W-1:0] vrd_idx_q[0:3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vrd_v_q <= 4'd0;
    end else begin
      vrd_v_q <= {vrd_v_q[2:0], rq_evict_p4};
    end
  end

  always @(posedge clk) begin
    vrd_idx_q[0] <= vic_free_idx;
    vrd_idx_q[1] <= vrd_idx_q[0];
    vrd_idx_q[2] <= vrd_idx_q[1];
    vrd_idx_q[3] <= vrd_idx_q[2];
  end

  assign pipe_vic_rd_v   = vrd_v_q[3];
  assign pipe_vic_rd_idx = vrd_idx_q[3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valloc_prev_q <= 1'b0;
    end else begin
      valloc_prev_q <= rq_evict_p4;
    end
  end

  always @(posedge clk) begin
    valloc_line_prev_q <= vline_p4;
    valloc_idx_prev_q  <= vic_free_idx;
  end

  // HELD WBACK
  // A WriteBack or Evict that overtook a snoop already sent to its core gets
  // its WbAck only after that core's snoop response, so the core never sees
  // the snoop after its WbAck. The writeback slot and the response slot are
  // freed at once, and the snoop response reserves a response slot again at
  // its pick. A held WbAck must not keep its slot, because the snoop response
  // can queue behind a later WriteBack of the same core that needs that slot.
  reg [CL2_NCORE-1:0] wback_v_q;
  reg [CL2_TXN_W-1:0] wback_txn_q[0:CL2_NCORE-1];
  wire wback_hold_p4 = sr_wbe_p4 && !sr_retry_p4 && snp_core_busy[core_p4] &&
      (snp_busy_line_flat[core_p4*CL2_LA_W+:CL2_LA_W] == line_p4);
  wire wback_release_p4 = sr_snp_p4 && wback_v_q[core_p4];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wback_v_q <= {CL2_NCORE{1'b0}};
    end else begin
      if (wback_release_p4) begin
        wback_v_q[core_p4] <= 1'b0;
      end
      if (wback_hold_p4) begin
        wback_v_q[core_p4] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (wback_hold_p4) begin
      wback_txn_q[core_p4] <= txn_p4;
    end
  end

  // OUTCOMES TO THE MSHR FILE
  assign pipe_p4_mshr_v = v_p4 && (req_p4 || send_p4 || inst_p4);
  assign pipe_p4_mshr = mshr_p4;
  assign pipe_p4_new = new_p4;
  assign pipe_p4_retire = rq_amo_p4 || rq_grant_p4 || rq_join_p4;
  assign pipe_p4_wait_mshr = rq_chain_p4;
  assign pipe_p4_pred = tail_p4;
  assign pipe_p4_wait_victim = rq_vwait_p4;
  assign pipe_p4_victim = vic_hit_idx_p4;
  assign pipe_p4_wait_way = rq_waitway_p4;
  assign pipe_p4_replay      = ((rq_blocked_p4 || rq_noway_p4) && wake_now_p4) ||
      (rq_vic_p4 && vic_retire);
  assign pipe_p4_pin = rq_snoop_p4 || rq_alloc_p4;
  assign pipe_p4_miss = rq_alloc_p4 || rq_noway_p4;
  assign pipe_p4_way = rq_alloc_p4 ? vway_p4 : hit_way_p4;
  assign pipe_p4_dir_final = rq_take_p4 ? taken_dir : dir_owner(1'b0, core_p4);
  assign pipe_p4_ar_defer = (rq_alloc_p4 || rq_noway_p4) && !ar_p4 && !vic_take_p4;
  assign pipe_p4_wait_take = !hit_p4;
  assign pipe_p4_take = rq_take_p4;
  assign pipe_p4_installed = in_p4;
  assign pipe_p4_sent = sd_p4;
  assign pipe_p4_merge = sr_wb_merge_p4 && !sr_retry_p4;
  assign pipe_p4_merge_mshr = merge_mshr_p4;
  assign pipe_p4_merge_data = (sop_p4 == CL2_SRSP_WRITEBACK);
  assign pipe_p4_core = core_p4;
  assign pipe_p4_join = rq_join_p4;
  assign pipe_p4_join_mshr = tail_p4;

  assign pipe_p4_srsp_done = sr_p4 && !sr_retry_p4;
  assign pipe_p4_srsp_retry = sr_retry_p4;
  assign pipe_p4_slot = core_p4;

  // OUTCOMES TO THE TRACKER
  assign pipe_p4_trk_act = rq_grant_p4 || sd_p4;
  assign pipe_p4_trk_idx = trk_p4;
  assign pipe_p4_line = line_p4;
  assign pipe_p4_trk_core = core_p4;
  assign pipe_p4_trk_free = rq_amo_p4 && (src_p4 < CL2_SRC_IO);

  // OUTCOMES TO THE SNOOP ENGINE
  assign pipe_p4_snp_new = rq_snoop_p4 || (rq_evict_p4 && |vholders_p4);
  assign pipe_p4_snp_idx = rq_snoop_p4 ? {1'b0, mshr_p4} : (VIC_BASE | {3'd0, vic_free_idx});
  assign pipe_p4_snp_targets = rq_snoop_p4 ? (op_rs_p4 ? owner_bit_p4 : others_p4) : vholders_p4;
  assign pipe_p4_snp_opcode = (rq_snoop_p4 && op_rs_p4) ? CL2_SNP_SHARED : CL2_SNP_INVALIDATE;
  assign pipe_p4_snp_line = rq_snoop_p4 ? line_p4 : vline_p4;
  assign pipe_p4_snp_close = sr_snp_p4;
  assign pipe_p4_snp_unsend = sr_wb_vic_p4 || (sr_wb_tag_p4 && snooper_hit_p4);
  assign pipe_p4_snp_close_idx = sr_snp_p4 ? sidx_p4 : sr_wb_vic_p4 ?
      (VIC_BASE | {3'd0, vic_hit_idx_p4}) : {1'b0, snooper_p4};

  // OUTCOMES TO THE VICTIM BUFFER
  assign pipe_p4_vic_alloc = rq_evict_p4;
  assign pipe_p4_vic_idx = vic_free_idx;
  assign pipe_p4_vic_line = vline_p4;
  assign pipe_p4_vic_holders = vholders_p4;
  assign pipe_p4_vic_dirty = vdir_p4[CL2_DIR_DIRTY];
  assign pipe_p4_vic_upd = sr_vsnp_p4 || sr_wb_vic_p4;
  assign pipe_p4_vic_upd_idx = sr_vsnp_p4 ? svic_p4 : vic_hit_idx_p4;
  assign pipe_p4_vic_upd_data = sr_data_p4;

  assign pipe_p4_vic_claim = rq_take_p4;
  assign pipe_p4_vic_claim_idx = vic_hit_idx_p4;
  assign pipe_p4_vic_drop = in_p4 && vsrc_p4;
  assign pipe_p4_vic_drop_idx = vidx_p4;

  // OUTCOMES TO THE RESPONSE UNIT
  assign pipe_p4_rspd = rq_data_p4 || sd_p4;
  assign pipe_p4_rspd_early = early_use_p4;
  assign pipe_p4_rspd_lb = sd_p4;
  assign pipe_p4_rspd_lbsel = lbsel_p4;
  assign pipe_p4_rspd_err = sd_p4 && ferr_p4;
  assign pipe_p4_rsp_opcode = rq_upgrade_p4 ? CL2_RSP_UPGRADE_ACK :
      rq_amo_p4 ? CL2_RSP_AMO_RESULT : sr_p4 ? CL2_RSP_WB_ACK :
      ((rq_data_p4 && give_shared_p4) || (sd_p4 && !dfin_p4[CL2_DIR_OWNER_V])) ?
      CL2_RSP_DATA_SHARED : CL2_RSP_DATA_UNIQUE;
  assign pipe_p4_rsp_txn = wback_release_p4 ? wback_txn_q[core_p4] : txn_p4;
  assign pipe_p4_rsp_ctag = (rq_amo_p4 || sr_p4) ? {CL2_CTAG_W{1'b0}} : {MY_BANK, trk_p4};
  assign pipe_p4_rsp_dest = src_p4;
  assign pipe_p4_rsp_crit = crit_p4;
  assign pipe_p4_rspc = rq_upgrade_p4 || rq_amo_p4 || (sr_wbe_p4 && !sr_retry_p4 && !wback_hold_p4) ||
      wback_release_p4;
  assign pipe_p4_rspc_status = rq_amo_p4 ? CL2_STATUS_UNSUPP : CL2_STATUS_OKAY;
  assign pipe_p4_release_slot = sr_retry_p4 || wback_hold_p4 ||
      (rq_p4 && !rq_amo_p4 && !rq_grant_p4);
  assign pipe_p4_release_dest = src_p4;
  assign pipe_wback_held = wback_v_q;

  // MERGE INTO A LINE BUFFER
  // A WriteBack that meets a forwarded but not yet installed fill lands in
  // the MSHR's second line buffer, half 0 now and half 1 next cycle.
  reg                   lbb_second_q;
  reg  [CL2_MSHR_W-1:0] lbb_mshr_q;
  reg  [CL2_BEAT_W-1:0] lbb_half1_q;
  wire                  lbb_first = pipe_p4_merge && pipe_p4_merge_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lbb_second_q <= 1'b0;
    end else begin
      lbb_second_q <= lbb_first;
    end
  end

  always @(posedge clk) begin
    lbb_mshr_q  <= merge_mshr_p4;
    lbb_half1_q <= wb_p4_data[CL2_LINE_W-1:CL2_BEAT_W];
  end

  assign pipe_lbb_we         = lbb_first || lbb_second_q;
  assign pipe_lbb_waddr      = lbb_first ? {merge_mshr_p4, 1'b0} : {lbb_mshr_q, 1'b1};
  assign pipe_lbb_wdata      = lbb_first ? wb_p4_data[CL2_BEAT_W-1:0] : lbb_half1_q;

  // WAY PREDICTOR EVENTS
  assign pipe_waypred_hit    = early_use_p4;
  assign pipe_waypred_miss   = early_p4 && !early_use_p4;

  // PROTOCOL ERROR
  assign pipe_proto_err      = sr_proto_p4 && !sr_retry_p4;
  assign pipe_proto_err_line = line_p4;

endmodule
