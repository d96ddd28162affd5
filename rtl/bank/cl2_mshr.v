// MSHR file with address chains, way pins, AXI read launch and fill forwarding.
module cl2_mshr #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512
) (
    clk,
    rst_n,
    pipe_p0_alloc,
    pipe_p0_alloc_mshr,
    pipe_p0_line,
    pipe_p0_crit,
    pipe_p0_opcode,
    pipe_p0_src,
    pipe_p0_txn,
    pipe_p0_alloc_trk_idx,
    pipe_p0_mop,
    pipe_p0_mway,
    mshr_free_idx,
    mshr_free_ok,
    arb_next_mshr_v,
    arb_next_mshr,
    pipe_p0_drop,
    arb_pick_mshr,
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
    mshr_rd_vsrc,
    mshr_rd_victim,
    mshr_rd_lbhit,
    mshr_rd_nowrite,
    mshr_rd_rmw,
    mshr_rd_mnt,
    mshr_rd_mop,
    mshr_rd_mway,
    mshr_rd_linked,
    mshr_mrg,
    mshr_mnt,
    mshr_want_replay,
    mshr_want_send,
    mshr_want_install,
    mshr_lbsel,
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
    pipe_p4_mshr_v,
    pipe_p4_mshr,
    pipe_p4_new,
    pipe_p4_retire,
    pipe_p4_wait_mshr,
    pipe_p4_pred,
    pipe_p4_wait_victim,
    pipe_p4_victim,
    pipe_p4_wait_take,
    pipe_p4_take,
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
    pipe_p4_lbhit,
    pipe_p4_rmw,
    pipe_p4_relink,
    pipe_p4_nolink,
    pipe_p4_line,
    mrg_done_v,
    mrg_done_mshr,
    mrg_done_write,
    mshr_join_ok,
    snp_done_v,
    snp_done_idx,
    vic_valid,
    vic_takeable,
    vic_retire,
    ctl_mask_write,
    pipe_p3_ar,
    pipe_p3_ar_mshr,
    pipe_p3_ar_line,
    pipe_p3_ar_half,
    mshr_ar_free,
    bank_ar_valid,
    bank_ar_line,
    bank_ar_half,
    bank_ar_mshr,
    axm_ar_ready,
    axm_r_valid,
    axm_r_mshr,
    axm_r_half,
    axm_r_last,
    axm_r_err,
    axm_r_data,
    mshr_lba_we,
    mshr_lba_waddr,
    mshr_lba_wdata,
    mshr_fill_err,
    mshr_fill_err_line,
    rsp_fwd_ok,
    rsp_sfwd_ok,
    arb_fwd_slot_ok,
    mshr_fwd_query_dest,
    mshr_src_flat,
    mshr_fwd_resv,
    mshr_fwd_cancel,
    mshr_fwd_go,
    mshr_fwd_data0,
    mshr_fwd_data1,
    mshr_fwd_dest,
    mshr_fwd_txn,
    mshr_fwd_tracker,
    mshr_fwd_crit,
    mshr_fwd_line,
    mshr_fwd_opcode,
    pipe_p3_sfwd_idx,
    mshr_sfwd_opcode,
    mshr_sfwd_ok,
    pipe_p3_sfwd,
    mshr_sfwd_resv,
    pipe_p4_sfwd_idx,
    pipe_p4_sfwd,
    pipe_p4_sfwd_opcode,
    pipe_p4_sfwd_data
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

  // ALLOCATION AT P0
  input wire pipe_p0_alloc;
  input wire [CL2_MSHR_W-1:0] pipe_p0_alloc_mshr;
  input wire [CL2_LA_W-1:0] pipe_p0_line;
  input wire pipe_p0_crit;
  input wire [CL2_REQ_OP_W-1:0] pipe_p0_opcode;
  input wire [CL2_SRC_W-1:0] pipe_p0_src;
  input wire [CL2_TXN_W-1:0] pipe_p0_txn;
  input wire [CL2_TRACKER_W-1:0] pipe_p0_alloc_trk_idx;
  input wire [CL2_MOP_W-1:0] pipe_p0_mop;
  input wire [CL2_WAY_W-1:0] pipe_p0_mway;  // way of a by-way operation
  output wire [CL2_MSHR_W-1:0] mshr_free_idx;
  output wire mshr_free_ok;

  // ARBITER PICK AND P0 READ
  input wire arb_next_mshr_v;
  input wire [CL2_MSHR_W-1:0] arb_next_mshr;
  input wire pipe_p0_drop;
  input wire [CL2_MSHR_W-1:0] arb_pick_mshr;
  output wire [CL2_LA_W-1:0] mshr_rd_line;
  output wire mshr_rd_crit;
  output wire [CL2_REQ_OP_W-1:0] mshr_rd_opcode;
  output wire [CL2_SRC_W-1:0] mshr_rd_src;
  output wire [CL2_TXN_W-1:0] mshr_rd_txn;
  output wire [CL2_TRACKER_W-1:0] mshr_rd_tracker;
  output wire [CL2_WAY_W-1:0] mshr_rd_way;
  output wire mshr_rd_lbsel;
  output wire mshr_rd_fill_err;
  output wire [CL2_DIR_W-1:0] mshr_rd_dir;
  output wire mshr_rd_vsrc;
  output wire [CL2_VICTIM_W-1:0] mshr_rd_victim;
  output wire mshr_rd_lbhit;
  output wire mshr_rd_nowrite;  // a merge result that writes no data
  output wire mshr_rd_rmw;  // the install writes a merge result
  output wire [CL2_MSHRS-1:0] mshr_mrg;  // the entry may go into the merge path
  output wire mshr_rd_mnt;
  output wire [CL2_MOP_W-1:0] mshr_rd_mop;
  output wire [CL2_WAY_W-1:0] mshr_rd_mway;
  output wire mshr_rd_linked;
  output wire [CL2_MSHRS-1:0] mshr_mnt;

  // WORK OFFERED TO THE ARBITER
  output wire [CL2_MSHRS-1:0] mshr_want_replay;
  output wire [CL2_MSHRS-1:0] mshr_want_send;
  output wire [CL2_MSHRS-1:0] mshr_want_install;
  output wire [CL2_MSHRS-1:0] mshr_lbsel;

  // STATE FOR THE PIPELINE
  output wire [CL2_MSHRS*CL2_LA_W-1:0] mshr_line_flat;
  output wire [CL2_MSHRS-1:0] mshr_valid;
  output wire [CL2_MSHRS-1:0] mshr_linked;
  output wire [CL2_MSHRS-1:0] mshr_tail;
  output wire [CL2_MSHRS-1:0] mshr_pin_v;
  output wire [CL2_MSHRS*CL2_WAY_W-1:0] mshr_pin_way_flat;
  output wire [CL2_MSHRS-1:0] mshr_miss;
  output wire [CL2_MSHRS-1:0] mshr_sent;
  output wire [CL2_MSHRS-1:0] mshr_installed;
  output wire [CL2_MSHRS-1:0] mshr_inpipe;
  output wire [CL2_MSHRS-1:0] mshr_ar_done;

  // P4 OUTCOME
  input wire pipe_p4_mshr_v;
  input wire [CL2_MSHR_W-1:0] pipe_p4_mshr;
  input wire pipe_p4_new;
  input wire pipe_p4_retire;
  input wire pipe_p4_wait_mshr;
  input wire [CL2_MSHR_W-1:0] pipe_p4_pred;
  input wire pipe_p4_wait_victim;
  input wire [CL2_VICTIM_W-1:0] pipe_p4_victim;
  input wire pipe_p4_wait_take;
  input wire pipe_p4_take;
  input wire pipe_p4_wait_way;
  input wire pipe_p4_replay;
  input wire pipe_p4_pin;
  input wire pipe_p4_miss;
  input wire [CL2_WAY_W-1:0] pipe_p4_way;
  input wire [CL2_DIR_W-1:0] pipe_p4_dir_final;
  input wire pipe_p4_ar_defer;
  input wire pipe_p4_installed;
  input wire pipe_p4_sent;
  input wire pipe_p4_merge;
  input wire [CL2_MSHR_W-1:0] pipe_p4_merge_mshr;
  input wire pipe_p4_merge_data;
  input wire [CL2_CORE_W-1:0] pipe_p4_core;
  input wire pipe_p4_join;
  input wire [CL2_MSHR_W-1:0] pipe_p4_join_mshr;
  input wire pipe_p4_lbhit;  // a snooping hit whose line goes into line buffer B
  input wire pipe_p4_rmw;  // the line went into the merge path
  input wire pipe_p4_relink;  // a by-way operation found its line
  input wire pipe_p4_nolink;  // a by-way operation gave way and starts again
  input wire [CL2_LA_W-1:0] pipe_p4_line;

  // MERGE RESULT IN LINE BUFFER B
  input wire mrg_done_v;
  input wire [CL2_MSHR_W-1:0] mrg_done_mshr;
  input wire mrg_done_write;
  output wire [CL2_MSHRS-1:0] mshr_join_ok;

  // WAKE-UP SOURCES
  input wire snp_done_v;
  input wire [CL2_STAG_IDX_W-1:0] snp_done_idx;
  input wire [CL2_VICTIMS-1:0] vic_valid;
  input wire [CL2_VICTIMS-1:0] vic_takeable;
  input wire vic_retire;
  input wire ctl_mask_write;

  // AXI READ
  input wire pipe_p3_ar;
  input wire [CL2_MSHR_W-1:0] pipe_p3_ar_mshr;
  input wire [CL2_LA_W-1:0] pipe_p3_ar_line;
  input wire pipe_p3_ar_half;
  output wire mshr_ar_free;
  output wire bank_ar_valid;
  output wire [CL2_LA_W-1:0] bank_ar_line;
  output wire bank_ar_half;
  output wire [CL2_MSHR_W-1:0] bank_ar_mshr;
  input wire axm_ar_ready;

  // FILL BEATS
  input wire axm_r_valid;
  input wire [CL2_MSHR_W-1:0] axm_r_mshr;
  input wire axm_r_half;
  input wire axm_r_last;
  input wire axm_r_err;
  input wire [CL2_BEAT_W-1:0] axm_r_data;
  output wire mshr_lba_we;
  output wire [CL2_MSHR_W:0] mshr_lba_waddr;
  output wire [CL2_BEAT_W-1:0] mshr_lba_wdata;
  output wire mshr_fill_err;
  output wire [CL2_LA_W-1:0] mshr_fill_err_line;

  // FILL FORWARDING
  input wire rsp_fwd_ok;
  input wire rsp_sfwd_ok;  // the data port is free two and three cycles on
  input wire arb_fwd_slot_ok;
  output wire [CL2_SRC_W-1:0] mshr_fwd_query_dest;
  output wire [CL2_MSHRS*CL2_SRC_W-1:0] mshr_src_flat;
  output wire mshr_fwd_resv;
  output wire mshr_fwd_cancel;
  output wire mshr_fwd_go;
  output wire [CL2_BEAT_W-1:0] mshr_fwd_data0;
  output wire [CL2_BEAT_W-1:0] mshr_fwd_data1;
  output wire [CL2_SRC_W-1:0] mshr_fwd_dest;
  output wire [CL2_TXN_W-1:0] mshr_fwd_txn;
  output wire [CL2_TRACKER_W-1:0] mshr_fwd_tracker;
  output wire mshr_fwd_crit;
  output wire [CL2_LA_W-1:0] mshr_fwd_line;
  output wire [CL2_RSP_OP_W-1:0] mshr_fwd_opcode;

  // SNOOP DATA FORWARDING
  // A snoop response that completes a snooping hit's snoops reserves the
  // forward path at P3, loads it with its data at P4 and sends in the two
  // cycles after. The MSHR retires at that P4.
  input wire [CL2_MSHR_W-1:0] pipe_p3_sfwd_idx;
  output wire [CL2_REQ_OP_W-1:0] mshr_sfwd_opcode;
  output wire mshr_sfwd_ok;
  input wire pipe_p3_sfwd;
  output wire mshr_sfwd_resv;
  input wire [CL2_MSHR_W-1:0] pipe_p4_sfwd_idx;
  input wire pipe_p4_sfwd;
  input wire [CL2_RSP_OP_W-1:0] pipe_p4_sfwd_opcode;
  input wire [CL2_LINE_W-1:0] pipe_p4_sfwd_data;

  // ENTRY STATE
  reg     [    CL2_MSHRS-1:0] valid_q;
  reg     [    CL2_MSHRS-1:0] inpipe_q;
  reg     [    CL2_MSHRS-1:0] linked_q;
  reg     [    CL2_MSHRS-1:0] tail_q;
  reg     [    CL2_MSHRS-1:0] wait_m_q;
  reg     [    CL2_MSHRS-1:0] wait_v_q;
  reg     [    CL2_MSHRS-1:0] wait_w_q;
  reg     [    CL2_MSHRS-1:0] replay_q;
  reg     [    CL2_MSHRS-1:0] miss_q;
  reg     [    CL2_MSHRS-1:0] pin_q;
  reg     [    CL2_MSHRS-1:0] ar_need_q;
  reg     [    CL2_MSHRS-1:0] ar_done_q;
  reg     [    CL2_MSHRS-1:0] got0_q;
  reg     [    CL2_MSHRS-1:0] got1_q;
  reg     [    CL2_MSHRS-1:0] ferr_q;
  reg     [    CL2_MSHRS-1:0] lbsel_q;
  reg     [    CL2_MSHRS-1:0] installed_q;
  reg     [    CL2_MSHRS-1:0] sent_q;
  reg     [    CL2_MSHRS-1:0] first_q;
  reg     [    CL2_MSHRS-1:0] wait_t_q;
  reg     [    CL2_MSHRS-1:0] vsrc_q;
  reg     [    CL2_MSHRS-1:0] lbhit_q;
  reg     [    CL2_MSHRS-1:0] rmw_wait_q;  // line in the merge path
  reg     [    CL2_MSHRS-1:0] rmw_ready_q;  // merge result waits for its write slot
  reg     [    CL2_MSHRS-1:0] rmw_nowr_q;

  reg     [     CL2_LA_W-1:0] line_q                                                [0:CL2_MSHRS-1];
  reg                         crit_q                                                [0:CL2_MSHRS-1];
  reg     [ CL2_REQ_OP_W-1:0] opcode_q                                              [0:CL2_MSHRS-1];
  reg     [    CL2_SRC_W-1:0] src_q                                                 [0:CL2_MSHRS-1];
  reg     [    CL2_TXN_W-1:0] txn_q                                                 [0:CL2_MSHRS-1];
  reg     [CL2_TRACKER_W-1:0] trk_q                                                 [0:CL2_MSHRS-1];
  reg     [   CL2_MSHR_W-1:0] wait_mi_q                                             [0:CL2_MSHRS-1];
  reg     [ CL2_VICTIM_W-1:0] wait_vi_q                                             [0:CL2_MSHRS-1];
  reg     [    CL2_WAY_W-1:0] way_q                                                 [0:CL2_MSHRS-1];
  reg     [    CL2_DIR_W-1:0] dir_q                                                 [0:CL2_MSHRS-1];
  reg     [    CL2_MOP_W-1:0] mop_q                                                 [0:CL2_MSHRS-1];
  reg     [    CL2_WAY_W-1:0] mway_q                                                [0:CL2_MSHRS-1];

  wire    [    CL2_MSHRS-1:0] fill_done = got0_q & got1_q;

  // FREE ENTRY
  reg     [   CL2_MSHR_W-1:0] free_idx;
  reg     [     CL2_MSHR_W:0] free_cnt_q;
  integer                     i;

  always @(*) begin
    free_idx = {CL2_MSHR_W{1'b0}};
    for (i = CL2_MSHRS - 1; i >= 0; i = i - 1) begin
      if (!valid_q[i]) begin
        free_idx = i[CL2_MSHR_W-1:0];
      end
    end
  end

  assign mshr_free_idx = free_idx;

  // JOINED READSHARED REQUESTERS, ONE PER CORE
  reg [CL2_MSHRS*CL2_NCORE-1:0] join_vec_q;
  reg [CL2_TXN_W-1:0] join_txn_q[0:CL2_MSHRS*CL2_NCORE-1];
  reg [CL2_TRACKER_W-1:0] join_trk_q[0:CL2_MSHRS*CL2_NCORE-1];
  reg join_crit_q[0:CL2_MSHRS*CL2_NCORE-1];

  // CURRENT REQUESTER
  // Once the first grant has gone, the entry answers its joined requesters
  // one send at a time, lowest core first.
  reg [CL2_CORE_W-1:0] next_core[0:CL2_MSHRS-1];
  reg [CL2_SRC_W-1:0] cur_src[0:CL2_MSHRS-1];
  integer c;

  always @(*) begin
    for (i = 0; i < CL2_MSHRS; i = i + 1) begin
      next_core[i] = {CL2_CORE_W{1'b0}};
      for (c = CL2_NCORE - 1; c >= 0; c = c - 1) begin
        if (join_vec_q[i*CL2_NCORE+c]) begin
          next_core[i] = c[CL2_CORE_W-1:0];
        end
      end
      cur_src[i] = (first_q[i] && (join_vec_q[i*CL2_NCORE+:CL2_NCORE] != {CL2_NCORE{1'b0}})) ?
          {{(CL2_SRC_W - CL2_CORE_W) {1'b0}}, next_core[i]} : src_q[i];
    end
  end

  // REQUESTER KINDS
  // A prefetch entry answers nobody, and neither it nor an I/O entry takes
  // joined readers or forwards its fill.
  reg [CL2_MSHRS-1:0] quiet;
  reg [CL2_MSHRS-1:0] rmw_vec;  // AMOs and I/O writes, which end in the merge path
  reg [CL2_MSHRS-1:0] from_core;
  integer k;

  always @(*) begin
    for (k = 0; k < CL2_MSHRS; k = k + 1) begin
      quiet[k] = (src_q[k] == CL2_SRC_PF);
      rmw_vec[k]   = (opcode_q[k] == CL2_REQ_AMO) ||
          ((src_q[k] == CL2_SRC_IO) && (opcode_q[k] != CL2_REQ_READ_SHARED));
      from_core[k] = (src_q[k] < CL2_SRC_IO);
    end
  end

  // RETIREMENT
  wire p4_sent_evt = pipe_p4_mshr_v && pipe_p4_sent;
  wire p4_inst_evt = pipe_p4_mshr_v && pipe_p4_installed;
  wire [CL2_NCORE-1:0] p4_join_left = join_vec_q[pipe_p4_mshr*CL2_NCORE+:CL2_NCORE] &
      ~((first_q[pipe_p4_mshr] ? {{(CL2_NCORE - 1) {1'b0}}, 1'b1} : {CL2_NCORE{1'b0}}) <<
      next_core[pipe_p4_mshr]);
  wire p4_last_send = (p4_join_left == {CL2_NCORE{1'b0}});
  wire retire = pipe_p4_mshr_v && (pipe_p4_retire ||
      (p4_inst_evt && (sent_q[pipe_p4_mshr] || quiet[pipe_p4_mshr])) ||
      (p4_sent_evt && p4_last_send && installed_q[pipe_p4_mshr]));
  wire [CL2_MSHR_W-1:0] retire_idx = pipe_p4_mshr;

  // Entries counted free exclude the one allocated this cycle, so the
  // registered eligibility never promises an entry twice.
  wire [CL2_MSHR_W:0] free_cnt_next = free_cnt_q + {{CL2_MSHR_W{1'b0}}, retire} -
      {{CL2_MSHR_W{1'b0}}, pipe_p0_alloc};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_cnt_q <= CL2_MSHRS[CL2_MSHR_W:0];
    end else begin
      free_cnt_q <= free_cnt_next;
    end
  end

  assign mshr_free_ok = (free_cnt_next != {(CL2_MSHR_W + 1) {1'b0}});

  // PIN RELEASE AND WAY WAKE-UPS
  wire pin_release = retire && pin_q[pipe_p4_mshr];
  wire [CL2_SET_W-1:0] release_set = cl2_set_of(line_q[pipe_p4_mshr]);

  // FILL FORWARDING
  // A fill is armed on its first beat and goes with the second. A snoop
  // response reserves at its P3, is loaded with the whole line at its P4
  // and goes in the next cycle. A fill that could arm takes the slot query,
  // so a snoop response in that cycle completes through its MSHR instead.
  reg fwd_q;
  reg fwd_snoop_q;
  reg [CL2_MSHR_W-1:0] fwd_mshr_q;
  reg [CL2_BEAT_W-1:0] fwd_data0_q;
  reg [CL2_BEAT_W-1:0] fwd_data1_q;
  reg [CL2_SRC_W-1:0] fwd_dest_q;
  reg [CL2_TXN_W-1:0] fwd_txn_q;
  reg [CL2_TRACKER_W-1:0] fwd_trk_q;
  reg fwd_crit_q;
  reg [CL2_LA_W-1:0] fwd_line_q;
  reg [CL2_RSP_OP_W-1:0] fwd_opcode_q;
  // A fill with joined requesters is answered from the line buffer, and a
  // join in this cycle wins over the forward.
  wire r_entry_ok = valid_q[axm_r_mshr] && miss_q[axm_r_mshr] && pin_q[axm_r_mshr] &&
      !sent_q[axm_r_mshr] && !got0_q[axm_r_mshr] && !got1_q[axm_r_mshr] &&
      !inpipe_q[axm_r_mshr] && (axm_r_half == crit_q[axm_r_mshr]) && from_core[axm_r_mshr] &&
      (opcode_q[axm_r_mshr] != CL2_REQ_AMO) &&
      (join_vec_q[axm_r_mshr*CL2_NCORE+:CL2_NCORE] == {CL2_NCORE{1'b0}});
  wire r_join_now = pipe_p4_join && (pipe_p4_join_mshr == axm_r_mshr);
  wire fill_cand = axm_r_valid && !axm_r_err && !axm_r_last && r_entry_ok && !r_join_now && !fwd_q;
  wire fwd_arm = fill_cand && rsp_fwd_ok && arb_fwd_slot_ok;
  wire sfwd_ok = !fill_cand && !fwd_q && rsp_sfwd_ok && arb_fwd_slot_ok;
  wire fwd_go = fwd_q && (fwd_snoop_q || (axm_r_valid && (axm_r_mshr == fwd_mshr_q) && !axm_r_err));
  wire [CL2_MSHR_W-1:0] arm_mshr = pipe_p4_sfwd ? pipe_p4_sfwd_idx : axm_r_mshr;
  wire sfwd_crit = crit_q[pipe_p4_sfwd_idx];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_q       <= 1'b0;
      fwd_snoop_q <= 1'b0;
    end else begin
      fwd_q       <= fwd_arm || pipe_p4_sfwd;
      fwd_snoop_q <= pipe_p4_sfwd;
    end
  end

  always @(posedge clk) begin
    if (fwd_arm || pipe_p4_sfwd) begin
      fwd_mshr_q <= arm_mshr;
      fwd_dest_q <= src_q[arm_mshr];
      fwd_txn_q  <= txn_q[arm_mshr];
      fwd_trk_q  <= trk_q[arm_mshr];
      fwd_crit_q <= crit_q[arm_mshr];
      fwd_line_q <= line_q[arm_mshr];
    end
    if (pipe_p4_sfwd) begin
      fwd_data0_q  <= sfwd_crit ? pipe_p4_sfwd_data[CL2_LINE_W-1:CL2_BEAT_W] :
          pipe_p4_sfwd_data[CL2_BEAT_W-1:0];
      fwd_data1_q  <= sfwd_crit ? pipe_p4_sfwd_data[CL2_BEAT_W-1:0] :
          pipe_p4_sfwd_data[CL2_LINE_W-1:CL2_BEAT_W];
      fwd_opcode_q <= pipe_p4_sfwd_opcode;
    end else if (fwd_arm) begin
      fwd_data0_q  <= axm_r_data;
      fwd_opcode_q <= CL2_RSP_DATA_UNIQUE;
    end
  end

  assign mshr_fwd_resv       = fwd_arm;
  assign mshr_sfwd_resv      = pipe_p3_sfwd;
  assign mshr_fwd_query_dest = fill_cand ? src_q[axm_r_mshr] : src_q[pipe_p3_sfwd_idx];
  assign mshr_fwd_cancel     = fwd_q && !fwd_go;
  assign mshr_fwd_go         = fwd_go;
  assign mshr_fwd_data0      = fwd_data0_q;
  assign mshr_fwd_data1      = fwd_snoop_q ? fwd_data1_q : axm_r_data;
  assign mshr_fwd_dest       = fwd_dest_q;
  assign mshr_fwd_txn        = fwd_txn_q;
  assign mshr_fwd_tracker    = fwd_trk_q;
  assign mshr_fwd_crit       = fwd_crit_q;
  assign mshr_fwd_line       = fwd_line_q;
  assign mshr_fwd_opcode     = fwd_opcode_q;
  assign mshr_sfwd_ok        = sfwd_ok;
  assign mshr_sfwd_opcode    = opcode_q[pipe_p3_sfwd_idx];

  // AXI READ REGISTER
  reg                   ar_v_q;
  reg  [  CL2_LA_W-1:0] ar_line_q;
  reg                   ar_half_q;
  reg  [CL2_MSHR_W-1:0] ar_mshr_q;
  reg                   ar_pick_v;
  reg  [CL2_MSHR_W-1:0] ar_pick;
  wire                  ar_free = !ar_v_q || axm_ar_ready;
  wire                  ar_load_p3 = pipe_p3_ar;
  wire                  ar_load_need = ar_free && !pipe_p3_ar && ar_pick_v;

  always @(*) begin
    ar_pick_v = 1'b0;
    ar_pick   = {CL2_MSHR_W{1'b0}};
    for (i = CL2_MSHRS - 1; i >= 0; i = i - 1) begin
      if (ar_need_q[i]) begin
        ar_pick_v = 1'b1;
        ar_pick   = i[CL2_MSHR_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_v_q <= 1'b0;
    end else if (ar_load_p3 || ar_load_need) begin
      ar_v_q <= 1'b1;
    end else if (axm_ar_ready) begin
      ar_v_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ar_load_p3) begin
      ar_line_q <= pipe_p3_ar_line;
      ar_half_q <= pipe_p3_ar_half;
      ar_mshr_q <= pipe_p3_ar_mshr;
    end else if (ar_load_need) begin
      ar_line_q <= line_q[ar_pick];
      ar_half_q <= crit_q[ar_pick];
      ar_mshr_q <= ar_pick;
    end
  end

  assign mshr_ar_free  = ar_free;
  assign bank_ar_valid = ar_v_q;
  assign bank_ar_line  = ar_line_q;
  assign bank_ar_half  = ar_half_q;
  assign bank_ar_mshr  = ar_mshr_q;

  // FILL BEATS INTO LINE BUFFER A
  wire r_done = axm_r_valid && axm_r_last;
  wire r_err_done = r_done && (axm_r_err || ferr_q[axm_r_mshr]);

  assign mshr_lba_we        = axm_r_valid;
  assign mshr_lba_waddr     = {axm_r_mshr, axm_r_half};
  assign mshr_lba_wdata     = axm_r_data;
  assign mshr_fill_err      = r_err_done;
  assign mshr_fill_err_line = line_q[axm_r_mshr];

  // ENTRY UPDATE
  // Level rules come first and event updates after them, so an event in the
  // same cycle wins.
  reg [CL2_MSHRS-1:0] valid_d, inpipe_d, linked_d, tail_d, wait_m_d, wait_v_d, wait_w_d;
  reg [CL2_MSHRS-1:0] replay_d, miss_d, pin_d, ar_need_d, ar_done_d, got0_d, got1_d;
  reg [CL2_MSHRS-1:0] ferr_d, lbsel_d, installed_d, sent_d, first_d, wait_t_d, vsrc_d;
  reg [CL2_MSHRS-1:0] lbhit_d;
  reg [CL2_MSHRS-1:0] rmw_wait_d, rmw_ready_d, rmw_nowr_d;
  reg [CL2_MSHRS*CL2_NCORE-1:0] join_vec_d;
  reg [CL2_DIR_W-1:0] merged_dir;
  integer j;

  always @(*) begin
    valid_d     = valid_q;
    inpipe_d    = inpipe_q;
    linked_d    = linked_q;
    tail_d      = tail_q;
    wait_m_d    = wait_m_q;
    wait_v_d    = wait_v_q;
    wait_w_d    = wait_w_q;
    replay_d    = replay_q;
    miss_d      = miss_q;
    pin_d       = pin_q;
    ar_need_d   = ar_need_q;
    ar_done_d   = ar_done_q;
    got0_d      = got0_q;
    got1_d      = got1_q;
    ferr_d      = ferr_q;
    lbsel_d     = lbsel_q;
    installed_d = installed_q;
    sent_d      = sent_q;
    first_d     = first_q;
    wait_t_d    = wait_t_q;
    vsrc_d      = vsrc_q;
    lbhit_d     = lbhit_q;
    rmw_wait_d  = rmw_wait_q;
    rmw_ready_d = rmw_ready_q;
    rmw_nowr_d  = rmw_nowr_q;
    join_vec_d  = join_vec_q;

    for (j = 0; j < CL2_MSHRS; j = j + 1) begin
      // victim retired, its data can be taken, or the old tag of its line has
      // been replaced
      if (wait_v_q[j] && (!vic_valid[wait_vi_q[j]] ||
          (wait_t_q[j] && vic_takeable[wait_vi_q[j]]) ||
          (!wait_t_q[j] && pin_release && (cl2_set_of(
              line_q[j]
          ) == release_set)))) begin
        wait_v_d[j] = 1'b0;
        wait_t_d[j] = 1'b0;
        replay_d[j] = 1'b1;
      end
      // way released in the set, victim entry freed or mask written
      if (wait_w_q[j] && (vic_retire || ctl_mask_write || (pin_release && (cl2_set_of(
              line_q[j]
          ) == release_set)))) begin
        wait_w_d[j] = 1'b0;
        replay_d[j] = 1'b1;
      end
      // a failed fill needs no way
      if (wait_w_q[j] && fill_done[j] && ferr_q[j] && !pin_q[j]) begin
        wait_w_d[j]    = 1'b0;
        replay_d[j]    = 1'b0;
        installed_d[j] = 1'b1;
      end
      // predecessor retired
      if (retire && wait_m_q[j] && (wait_mi_q[j] == retire_idx)) begin
        wait_m_d[j] = 1'b0;
        replay_d[j] = 1'b1;
      end
    end

    // snoops finished
    if (snp_done_v && !snp_done_idx[CL2_MSHR_W]) begin
      replay_d[snp_done_idx[CL2_MSHR_W-1:0]] = 1'b1;
    end

    // fill beats
    if (axm_r_valid) begin
      if (axm_r_half) begin
        got1_d[axm_r_mshr] = 1'b1;
      end else begin
        got0_d[axm_r_mshr] = 1'b1;
      end
      if (axm_r_err) begin
        ferr_d[axm_r_mshr] = 1'b1;
      end
    end
    if (fwd_go && !fwd_snoop_q) begin
      sent_d[fwd_mshr_q]  = 1'b1;
      first_d[fwd_mshr_q] = 1'b1;
    end

    // ReadShared joined
    if (pipe_p4_join) begin
      join_vec_d[{pipe_p4_join_mshr, pipe_p4_core}] = 1'b1;
    end

    // AXI read launched
    if (ar_load_p3) begin
      ar_done_d[pipe_p3_ar_mshr] = 1'b1;
    end
    if (ar_load_need) begin
      ar_need_d[ar_pick] = 1'b0;
      ar_done_d[ar_pick] = 1'b1;
    end

    // arbiter pick and dropped pick
    if (pipe_p0_drop) begin
      inpipe_d[arb_pick_mshr] = 1'b0;
    end
    if (arb_next_mshr_v) begin
      inpipe_d[arb_next_mshr] = 1'b1;
    end

    // merge of a WriteBack or Evict
    if (pipe_p4_merge && pipe_p4_merge_data) begin
      lbsel_d[pipe_p4_merge_mshr] = 1'b1;
    end

    // merge path result in line buffer B
    if (mrg_done_v) begin
      rmw_wait_d[mrg_done_mshr]  = 1'b0;
      rmw_ready_d[mrg_done_mshr] = 1'b1;
      rmw_nowr_d[mrg_done_mshr]  = !mrg_done_write;
      lbsel_d[mrg_done_mshr]     = 1'b1;
    end

    // P4 outcome
    if (pipe_p4_mshr_v) begin
      inpipe_d[pipe_p4_mshr] = 1'b0;
      replay_d[pipe_p4_mshr] = 1'b0;
      if ((pipe_p4_wait_mshr || pipe_p4_wait_victim || pipe_p4_wait_way || pipe_p4_replay ||
          pipe_p4_pin) && !pipe_p4_nolink) begin
        linked_d[pipe_p4_mshr] = 1'b1;
        if (pipe_p4_new) begin
          tail_d[pipe_p4_mshr] = 1'b1;
        end
      end
      if (pipe_p4_wait_mshr) begin
        wait_m_d[pipe_p4_mshr] = 1'b1;
        tail_d[pipe_p4_pred]   = 1'b0;
      end
      if (pipe_p4_wait_victim) begin
        wait_v_d[pipe_p4_mshr] = 1'b1;
        wait_t_d[pipe_p4_mshr] = pipe_p4_wait_take;
      end
      // the victim data stands in for both fill beats
      if (pipe_p4_take) begin
        vsrc_d[pipe_p4_mshr] = 1'b1;
        got0_d[pipe_p4_mshr] = 1'b1;
        got1_d[pipe_p4_mshr] = 1'b1;
      end
      if (pipe_p4_wait_way) begin
        wait_w_d[pipe_p4_mshr] = 1'b1;
      end
      if (pipe_p4_replay) begin
        replay_d[pipe_p4_mshr] = 1'b1;
      end
      if (pipe_p4_miss) begin
        miss_d[pipe_p4_mshr] = 1'b1;
      end
      if (pipe_p4_pin) begin
        pin_d[pipe_p4_mshr] = 1'b1;
        if (pipe_p4_miss) begin
          installed_d[pipe_p4_mshr] = 1'b0;
        end
      end
      if (pipe_p4_ar_defer && !ar_done_q[pipe_p4_mshr] &&
          !(ar_load_need && (ar_pick == pipe_p4_mshr))) begin
        ar_need_d[pipe_p4_mshr] = 1'b1;
      end
      if (pipe_p4_installed) begin
        installed_d[pipe_p4_mshr] = 1'b1;
      end
      // the line of a snooping hit is read into line buffer B
      if (pipe_p4_lbhit) begin
        lbsel_d[pipe_p4_mshr] = 1'b1;
        lbhit_d[pipe_p4_mshr] = 1'b1;
      end
      // installed from a victim entry, or the fill of an AMO or I/O merge,
      // answered by a replay that hits
      if (pipe_p4_installed && !rmw_ready_q[pipe_p4_mshr] && (vsrc_q[pipe_p4_mshr] ||
          (rmw_vec[pipe_p4_mshr] && !ferr_q[pipe_p4_mshr]))) begin
        miss_d[pipe_p4_mshr]   = 1'b0;
        replay_d[pipe_p4_mshr] = 1'b1;
      end
      // an AMO in the merge path has its answer scheduled and retires at
      // the write of its result
      if (pipe_p4_rmw) begin
        rmw_wait_d[pipe_p4_mshr] = 1'b1;
        sent_d[pipe_p4_mshr]     = 1'b1;
      end
      if (pipe_p4_sent) begin
        first_d[pipe_p4_mshr] = 1'b1;
        join_vec_d[pipe_p4_mshr*CL2_NCORE+:CL2_NCORE] = p4_join_left;
        if (p4_last_send) begin
          sent_d[pipe_p4_mshr] = 1'b1;
        end
      end
    end

    // retirement clears the entry
    if (retire) begin
      valid_d[retire_idx]     = 1'b0;
      inpipe_d[retire_idx]    = 1'b0;
      linked_d[retire_idx]    = 1'b0;
      tail_d[retire_idx]      = 1'b0;
      wait_m_d[retire_idx]    = 1'b0;
      wait_v_d[retire_idx]    = 1'b0;
      wait_w_d[retire_idx]    = 1'b0;
      replay_d[retire_idx]    = 1'b0;
      miss_d[retire_idx]      = 1'b0;
      pin_d[retire_idx]       = 1'b0;
      ar_need_d[retire_idx]   = 1'b0;
      ar_done_d[retire_idx]   = 1'b0;
      got0_d[retire_idx]      = 1'b0;
      got1_d[retire_idx]      = 1'b0;
      ferr_d[retire_idx]      = 1'b0;
      lbsel_d[retire_idx]     = 1'b0;
      installed_d[retire_idx] = 1'b0;
      sent_d[retire_idx]      = 1'b0;
      first_d[retire_idx]     = 1'b0;
      wait_t_d[retire_idx]    = 1'b0;
      vsrc_d[retire_idx]      = 1'b0;
      lbhit_d[retire_idx]     = 1'b0;
      rmw_wait_d[retire_idx]  = 1'b0;
      rmw_ready_d[retire_idx] = 1'b0;
      rmw_nowr_d[retire_idx]  = 1'b0;
    end

    // allocation at P0
    if (pipe_p0_alloc) begin
      valid_d[pipe_p0_alloc_mshr]     = 1'b1;
      inpipe_d[pipe_p0_alloc_mshr]    = 1'b1;
      linked_d[pipe_p0_alloc_mshr]    = 1'b0;
      tail_d[pipe_p0_alloc_mshr]      = 1'b0;
      wait_m_d[pipe_p0_alloc_mshr]    = 1'b0;
      wait_v_d[pipe_p0_alloc_mshr]    = 1'b0;
      wait_w_d[pipe_p0_alloc_mshr]    = 1'b0;
      replay_d[pipe_p0_alloc_mshr]    = 1'b0;
      miss_d[pipe_p0_alloc_mshr]      = 1'b0;
      pin_d[pipe_p0_alloc_mshr]       = 1'b0;
      ar_need_d[pipe_p0_alloc_mshr]   = 1'b0;
      ar_done_d[pipe_p0_alloc_mshr]   = 1'b0;
      got0_d[pipe_p0_alloc_mshr]      = 1'b0;
      got1_d[pipe_p0_alloc_mshr]      = 1'b0;
      ferr_d[pipe_p0_alloc_mshr]      = 1'b0;
      lbsel_d[pipe_p0_alloc_mshr]     = 1'b0;
      installed_d[pipe_p0_alloc_mshr] = 1'b0;
      sent_d[pipe_p0_alloc_mshr]      = 1'b0;
      first_d[pipe_p0_alloc_mshr]     = 1'b0;
      wait_t_d[pipe_p0_alloc_mshr]    = 1'b0;
      vsrc_d[pipe_p0_alloc_mshr]      = 1'b0;
      lbhit_d[pipe_p0_alloc_mshr]     = 1'b0;
      rmw_wait_d[pipe_p0_alloc_mshr]  = 1'b0;
      rmw_ready_d[pipe_p0_alloc_mshr] = 1'b0;
      rmw_nowr_d[pipe_p0_alloc_mshr]  = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q     <= {CL2_MSHRS{1'b0}};
      inpipe_q    <= {CL2_MSHRS{1'b0}};
      linked_q    <= {CL2_MSHRS{1'b0}};
      tail_q      <= {CL2_MSHRS{1'b0}};
      wait_m_q    <= {CL2_MSHRS{1'b0}};
      wait_v_q    <= {CL2_MSHRS{1'b0}};
      wait_w_q    <= {CL2_MSHRS{1'b0}};
      replay_q    <= {CL2_MSHRS{1'b0}};
      miss_q      <= {CL2_MSHRS{1'b0}};
      pin_q       <= {CL2_MSHRS{1'b0}};
      ar_need_q   <= {CL2_MSHRS{1'b0}};
      ar_done_q   <= {CL2_MSHRS{1'b0}};
      got0_q      <= {CL2_MSHRS{1'b0}};
      got1_q      <= {CL2_MSHRS{1'b0}};
      ferr_q      <= {CL2_MSHRS{1'b0}};
      lbsel_q     <= {CL2_MSHRS{1'b0}};
      installed_q <= {CL2_MSHRS{1'b0}};
      sent_q      <= {CL2_MSHRS{1'b0}};
      first_q     <= {CL2_MSHRS{1'b0}};
      wait_t_q    <= {CL2_MSHRS{1'b0}};
      vsrc_q      <= {CL2_MSHRS{1'b0}};
      lbhit_q     <= {CL2_MSHRS{1'b0}};
      rmw_wait_q  <= {CL2_MSHRS{1'b0}};
      rmw_ready_q <= {CL2_MSHRS{1'b0}};
      rmw_nowr_q  <= {CL2_MSHRS{1'b0}};
      join_vec_q  <= {(CL2_MSHRS * CL2_NCORE) {1'b0}};
    end else begin
      valid_q     <= valid_d;
      inpipe_q    <= inpipe_d;
      linked_q    <= linked_d;
      tail_q      <= tail_d;
      wait_m_q    <= wait_m_d;
      wait_v_q    <= wait_v_d;
      wait_w_q    <= wait_w_d;
      replay_q    <= replay_d;
      miss_q      <= miss_d;
      pin_q       <= pin_d;
      ar_need_q   <= ar_need_d;
      ar_done_q   <= ar_done_d;
      got0_q      <= got0_d;
      got1_q      <= got1_d;
      ferr_q      <= ferr_d;
      lbsel_q     <= lbsel_d;
      installed_q <= installed_d;
      sent_q      <= sent_d;
      first_q     <= first_d;
      wait_t_q    <= wait_t_d;
      vsrc_q      <= vsrc_d;
      lbhit_q     <= lbhit_d;
      rmw_wait_q  <= rmw_wait_d;
      rmw_ready_q <= rmw_ready_d;
      rmw_nowr_q  <= rmw_nowr_d;
      join_vec_q  <= join_vec_d;
    end
  end

  // ENTRY PAYLOAD
  // A join turns the single owner into sharers, so every requester gets
  // DataShared.
  reg  [CL2_DIR_W-1:0] joined_dir;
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

  always @(posedge clk) begin
    if (pipe_p0_alloc) begin
      line_q[pipe_p0_alloc_mshr]   <= pipe_p0_line;
      crit_q[pipe_p0_alloc_mshr]   <= pipe_p0_crit;
      opcode_q[pipe_p0_alloc_mshr] <= pipe_p0_opcode;
      src_q[pipe_p0_alloc_mshr]    <= pipe_p0_src;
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
      join_txn_q[{pipe_p4_join_mshr, pipe_p4_core}] <= txn_q[pipe_p4_mshr];
      join_trk_q[{pipe_p4_join_mshr, pipe_p4_core}] <= trk_q[pipe_p4_mshr];
      join_crit_q[{pipe_p4_join_mshr, pipe_p4_core}] <= crit_q[pipe_p4_mshr];
    end
  end

  // JOIN WINDOW
  // Open on a ReadShared miss holding its way until its first grant, its
  // install or a fill error, and never while an operation of the entry is in
  // the pipeline or its fill forward is armed.
  reg [CL2_MSHRS-1:0] join_ok;

  always @(*) begin
    for (i = 0; i < CL2_MSHRS; i = i + 1) begin
      join_ok[i] = valid_q[i] && miss_q[i] && pin_q[i] && !first_q[i] && !installed_q[i] &&
          !inpipe_q[i] && !ferr_q[i] && !vsrc_q[i] && (opcode_q[i] == CL2_REQ_READ_SHARED) &&
          from_core[i] &&
          !(fwd_q && (fwd_mshr_q == i[CL2_MSHR_W-1:0])) &&
          !join_vec_q[{i[CL2_MSHR_W-1:0], pipe_p4_core}] &&
          (src_q[i] != {{(CL2_SRC_W - CL2_CORE_W) {1'b0}}, pipe_p4_core});
    end
  end

  assign mshr_join_ok = join_ok;

  // P0 READ
  assign mshr_rd_line = line_q[arb_pick_mshr];
  wire [CL2_MSHR_W+CL2_CORE_W-1:0] rd_join = {arb_pick_mshr, next_core[arb_pick_mshr]};
  wire rd_joined = first_q[arb_pick_mshr] &&
      (join_vec_q[arb_pick_mshr*CL2_NCORE+:CL2_NCORE] != {CL2_NCORE{1'b0}});

  assign mshr_rd_crit     = rd_joined ? join_crit_q[rd_join] : crit_q[arb_pick_mshr];
  assign mshr_rd_opcode   = opcode_q[arb_pick_mshr];
  assign mshr_rd_src      = cur_src[arb_pick_mshr];
  assign mshr_rd_txn      = rd_joined ? join_txn_q[rd_join] : txn_q[arb_pick_mshr];
  assign mshr_rd_tracker  = rd_joined ? join_trk_q[rd_join] : trk_q[arb_pick_mshr];
  assign mshr_rd_way      = way_q[arb_pick_mshr];
  assign mshr_rd_lbsel    = lbsel_q[arb_pick_mshr];
  assign mshr_rd_fill_err = ferr_q[arb_pick_mshr];
  assign mshr_rd_dir      = dir_q[arb_pick_mshr];
  assign mshr_rd_vsrc     = vsrc_q[arb_pick_mshr] && !rmw_ready_q[arb_pick_mshr];
  assign mshr_rd_nowrite  = rmw_ready_q[arb_pick_mshr] && rmw_nowr_q[arb_pick_mshr];
  assign mshr_rd_rmw      = rmw_ready_q[arb_pick_mshr];
  assign mshr_rd_victim   = wait_vi_q[arb_pick_mshr];
  assign mshr_rd_lbhit    = lbhit_q[arb_pick_mshr];

  // WORK OFFERED

  // Maintenance operations hold source number CL2_NSRC, past every requester.
  localparam [CL2_SRC_W-1:0] SRC_MNT = CL2_NSRC[CL2_SRC_W-1:0];
  reg [CL2_MSHRS-1:0] mnt_vec;

  always @(*) begin
    for (i = 0; i < CL2_MSHRS; i = i + 1) begin
      mnt_vec[i] = valid_q[i] && (src_q[i] == SRC_MNT);
    end
  end

  assign mshr_mnt    = mnt_vec;
  assign mshr_mrg    = (rmw_vec & valid_q) | mnt_vec;
  assign mshr_rd_mnt = src_q[arb_pick_mshr] == SRC_MNT;
  assign mshr_rd_mop = mop_q[arb_pick_mshr];
  assign mshr_rd_mway = mway_q[arb_pick_mshr];
  assign mshr_rd_linked = linked_q[arb_pick_mshr];

  wire [CL2_MSHRS-1:0] idle = valid_q & ~inpipe_q;

  // A snooping hit whose line is in the line buffer completes as a send, so
  // the arbiter keeps installs off that line buffer's read port. A prefetch
  // retires at its install, or with a silent send after a failed fill that
  // had no way.
  assign mshr_want_replay = idle & replay_q & ~lbhit_q;
  assign mshr_want_send = (idle & replay_q & lbhit_q) |
      (idle & ~replay_q & miss_q & fill_done & ~sent_q & ~vsrc_q & (pin_q | installed_q) &
      ~(quiet & pin_q) & ~(rmw_vec & ~ferr_q));
  assign mshr_want_install = (idle & ~replay_q & miss_q & fill_done & pin_q & ~installed_q) |
      (idle & rmw_ready_q);
  assign mshr_lbsel = lbsel_q;

  // STATE OUT
  genvar g;
  generate
    for (g = 0; g < CL2_MSHRS; g = g + 1) begin : g_flat
      assign mshr_line_flat[g*CL2_LA_W+:CL2_LA_W]      = line_q[g];
      assign mshr_pin_way_flat[g*CL2_WAY_W+:CL2_WAY_W] = way_q[g];
      assign mshr_src_flat[g*CL2_SRC_W+:CL2_SRC_W]     = cur_src[g];
    end
  endgenerate

  assign mshr_valid     = valid_q;
  assign mshr_linked    = linked_q;
  assign mshr_tail      = tail_q;
  assign mshr_pin_v     = pin_q;
  assign mshr_miss      = miss_q;
  assign mshr_sent      = first_q;
  assign mshr_installed = installed_q;
  assign mshr_inpipe    = inpipe_q;
  assign mshr_ar_done   = ar_done_q | ar_need_q;

endmodule
