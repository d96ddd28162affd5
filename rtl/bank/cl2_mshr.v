// MSHR file with address chains, way pins, AXI read launch and fill forwarding.
module cl2_mshr #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512,
    parameter integer MSHRS = 32    // entries, at most CL2_MSHRS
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
    mshr_rd_fill_dec,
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
    mshr_retire,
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
    mshr_reader_wait,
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
    axm_r_dec,
    axm_r_data,
    mshr_lba_we,
    mshr_lba_waddr,
    mshr_lba_wdata,
    mshr_fill_err,
    mshr_fill_err_line,
    rsp_fwd_ok,
    rsp_sfwd_ok,
    arb_fwd_ok_vec,
    arb_fwd_own_vec,
    arb_fwd_other_vec,
    xbar_req_valid,
    xbar_req_src,
    mshr_fwd_query_dest,
    mshr_src_flat,
    mshr_src_hot,
    mshr_fwd_resv,
    mshr_fwd_cancel,
    mshr_fwd_go,
    mshr_fwd_port_go,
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
  output wire mshr_rd_fill_dec;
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
  output wire mshr_retire;  // the entry at P4 retires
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
  output wire [CL2_MSHRS-1:0] mshr_reader_wait;  // a ReadShared of the line waits behind the entry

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
  input wire axm_r_dec;  // with axm_r_err, the beat had DECERR
  input wire [CL2_BEAT_W-1:0] axm_r_data;
  output wire mshr_lba_we;
  output wire [CL2_MSHR_W:0] mshr_lba_waddr;
  output wire [CL2_BEAT_W-1:0] mshr_lba_wdata;
  output wire mshr_fill_err;
  output wire [CL2_LA_W-1:0] mshr_fill_err_line;

  // FILL FORWARDING
  input wire rsp_fwd_ok;
  input wire rsp_sfwd_ok;  // the data port is free two and three cycles on
  input wire [CL2_MSHRS-1:0] arb_fwd_ok_vec;
  input wire [CL2_MSHRS-1:0] arb_fwd_own_vec;
  input wire [CL2_MSHRS-1:0] arb_fwd_other_vec;
  input wire xbar_req_valid;
  input wire [CL2_SRC_W-1:0] xbar_req_src;
  output wire [CL2_SRC_W-1:0] mshr_fwd_query_dest;
  output wire [CL2_MSHRS*CL2_SRC_W-1:0] mshr_src_flat;
  output wire [CL2_MSHRS*CL2_NSRC-1:0] mshr_src_hot;
  output wire mshr_fwd_resv;
  output wire mshr_fwd_cancel;
  output wire mshr_fwd_go;
  output wire mshr_fwd_port_go;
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
  reg  [              MSHRS-1:0] valid_q;
  reg  [              MSHRS-1:0] inpipe_q;
  reg  [              MSHRS-1:0] linked_q;
  reg  [              MSHRS-1:0] tail_q;
  reg  [              MSHRS-1:0] wait_m_q;
  reg  [              MSHRS-1:0] wait_v_q;
  reg  [              MSHRS-1:0] wait_w_q;
  reg  [              MSHRS-1:0] replay_q;
  reg  [              MSHRS-1:0] miss_q;
  reg  [              MSHRS-1:0] pin_q;
  reg  [              MSHRS-1:0] ar_need_q;
  reg  [              MSHRS-1:0] ar_done_q;
  reg  [              MSHRS-1:0] got0_q;
  reg  [              MSHRS-1:0] got1_q;
  reg  [              MSHRS-1:0] ferr_q;
  reg  [              MSHRS-1:0] fdec_q;  // the fill error was a DECERR
  reg  [              MSHRS-1:0] lbsel_q;
  reg  [              MSHRS-1:0] installed_q;
  reg  [              MSHRS-1:0] sent_q;
  reg  [              MSHRS-1:0] first_q;
  reg  [              MSHRS-1:0] first_d;
  reg  [              MSHRS-1:0] wait_t_q;
  reg  [              MSHRS-1:0] vsrc_q;
  reg  [              MSHRS-1:0] lbhit_q;
  reg  [              MSHRS-1:0] rmw_wait_q;  // line in the merge path
  reg  [              MSHRS-1:0] rmw_ready_q;  // merge result waits for its write slot
  reg  [              MSHRS-1:0] rmw_nowr_q;
  reg  [              MSHRS-1:0] behind_q;  // a ReadShared waits behind the entry

  wire [              MSHRS-1:0] fill_done = got0_q & got1_q;

  // PAYLOAD TABLE
  reg  [           CL2_MSHR_W:0] free_cnt_q;
  wire                           free_v = free_cnt_q != {(CL2_MSHR_W + 1) {1'b0}};
  wire [ MSHRS*CL2_REQ_OP_W-1:0] opcode_flat;
  wire [    MSHRS*CL2_SRC_W-1:0] src_flat;
  wire [     MSHRS*CL2_NSRC-1:0] src_hot_flat;
  wire [    MSHRS*CL2_TXN_W-1:0] txn_flat;
  wire [MSHRS*CL2_TRACKER_W-1:0] trk_flat;
  wire [   MSHRS*CL2_MSHR_W-1:0] wait_mi_flat;
  wire [ MSHRS*CL2_VICTIM_W-1:0] wait_vi_flat;
  wire [              MSHRS-1:0] crit_q;
  wire [     MSHRS*CL2_LA_W-1:0] line_flat;
  wire [    MSHRS*CL2_WAY_W-1:0] way_flat;

  cl2_mshr_table #(
      .BANKS(BANKS),
      .SETS (SETS),
      .MSHRS(MSHRS)
  ) u_table (
      .clk                  (clk),
      .free_v               (free_v),
      .pipe_p0_alloc_mshr   (pipe_p0_alloc_mshr),
      .pipe_p0_line         (pipe_p0_line),
      .pipe_p0_crit         (pipe_p0_crit),
      .pipe_p0_opcode       (pipe_p0_opcode),
      .pipe_p0_src          (pipe_p0_src),
      .pipe_p0_txn          (pipe_p0_txn),
      .pipe_p0_alloc_trk_idx(pipe_p0_alloc_trk_idx),
      .pipe_p0_mop          (pipe_p0_mop),
      .pipe_p0_mway         (pipe_p0_mway),
      .pipe_p4_mshr_v       (pipe_p4_mshr_v),
      .pipe_p4_mshr         (pipe_p4_mshr),
      .pipe_p4_relink       (pipe_p4_relink),
      .pipe_p4_line         (pipe_p4_line),
      .pipe_p4_wait_mshr    (pipe_p4_wait_mshr),
      .pipe_p4_pred         (pipe_p4_pred),
      .pipe_p4_wait_victim  (pipe_p4_wait_victim),
      .pipe_p4_take         (pipe_p4_take),
      .pipe_p4_victim       (pipe_p4_victim),
      .pipe_p4_pin          (pipe_p4_pin),
      .pipe_p4_way          (pipe_p4_way),
      .pipe_p4_miss         (pipe_p4_miss),
      .pipe_p4_rmw          (pipe_p4_rmw),
      .pipe_p4_dir_final    (pipe_p4_dir_final),
      .pipe_p4_merge        (pipe_p4_merge),
      .pipe_p4_merge_mshr   (pipe_p4_merge_mshr),
      .pipe_p4_merge_data   (pipe_p4_merge_data),
      .pipe_p4_core         (pipe_p4_core),
      .pipe_p4_join         (pipe_p4_join),
      .pipe_p4_join_mshr    (pipe_p4_join_mshr),
      .mrg_done_v           (mrg_done_v),
      .mrg_done_mshr        (mrg_done_mshr),
      .mrg_done_write       (mrg_done_write),
      .line_flat            (line_flat),
      .crit_vec             (crit_q),
      .opcode_flat          (opcode_flat),
      .src_flat             (src_flat),
      .src_hot_flat         (src_hot_flat),
      .txn_flat             (txn_flat),
      .trk_flat             (trk_flat),
      .wait_mshr_flat       (wait_mi_flat),
      .wait_victim_flat     (wait_vi_flat),
      .way_flat             (way_flat),
      .arb_pick_mshr        (arb_pick_mshr),
      .rd_dir               (mshr_rd_dir),
      .rd_mop               (mshr_rd_mop),
      .rd_mway              (mshr_rd_mway)
  );

  // FREE ENTRY
  reg     [CL2_MSHR_W-1:0] free_idx;
  integer                  i;

  always @(*) begin
    free_idx = {CL2_MSHR_W{1'b0}};
    for (i = MSHRS - 1; i >= 0; i = i - 1) begin
      if (!valid_q[i]) begin
        free_idx = i[CL2_MSHR_W-1:0];
      end
    end
  end

  assign mshr_free_idx = free_idx;

  // REQUESTER KINDS
  // A prefetch entry answers nobody, and neither it nor an I/O entry takes
  // joined readers or forwards its fill. Maintenance operations hold source
  // number CL2_NSRC, past every requester.
  localparam [CL2_SRC_W-1:0] SRC_MNT = CL2_NSRC[CL2_SRC_W-1:0];
  reg [MSHRS-1:0] quiet;
  reg [MSHRS-1:0] rmw_vec;  // AMOs and I/O writes, which end in the merge path
  reg [MSHRS-1:0] from_core;
  reg [MSHRS-1:0] mnt_vec;
  reg [MSHRS-1:0] amo_vec;
  reg [MSHRS-1:0] reader_vec;  // ReadShared of a core or the I/O port
  reg [CL2_SRC_W-1:0] src;
  reg [CL2_REQ_OP_W-1:0] opcode;

  always @(*) begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      src = src_flat[i*CL2_SRC_W+:CL2_SRC_W];
      opcode = opcode_flat[i*CL2_REQ_OP_W+:CL2_REQ_OP_W];
      quiet[i] = (src == CL2_SRC_PF);
      rmw_vec[i] = (opcode == CL2_REQ_AMO) ||
          ((src == CL2_SRC_IO) && (opcode != CL2_REQ_READ_SHARED));
      from_core[i] = (src < CL2_SRC_IO);
      mnt_vec[i] = valid_q[i] && (src == SRC_MNT);
      amo_vec[i] = (opcode == CL2_REQ_AMO);
      reader_vec[i] = (opcode == CL2_REQ_READ_SHARED) && (src <= CL2_SRC_IO);
    end
  end

  // JOINED REQUESTERS
  wire [MSHRS-1:0] joiners_left;
  wire [MSHRS-1:0] join_ok;
  wire [MSHRS*CL2_SRC_W-1:0] cur_src_flat;
  wire [MSHRS*CL2_NSRC-1:0] cur_src_hot;
  wire join_last_send;
  wire fwd_armed;
  wire [CL2_MSHR_W-1:0] fwd_mshr;

  cl2_mshr_join #(
      .BANKS(BANKS),
      .SETS (SETS),
      .MSHRS(MSHRS)
  ) u_join (
      .clk              (clk),
      .rst_n            (rst_n),
      .valid_vec        (valid_q),
      .miss_vec         (miss_q),
      .pin_vec          (pin_q),
      .first_vec        (first_q),
      .first_next       (first_d),
      .installed_vec    (installed_q),
      .inpipe_vec       (inpipe_q),
      .fill_err_vec     (ferr_q),
      .vsrc_vec         (vsrc_q),
      .from_core_vec    (from_core),
      .opcode_flat      (opcode_flat),
      .src_flat         (src_flat),
      .src_hot_flat     (src_hot_flat),
      .txn_flat         (txn_flat),
      .trk_flat         (trk_flat),
      .crit_vec         (crit_q),
      .fwd_armed        (fwd_armed),
      .fwd_mshr         (fwd_mshr),
      .pipe_p4_mshr_v   (pipe_p4_mshr_v),
      .pipe_p4_mshr     (pipe_p4_mshr),
      .pipe_p4_sent     (pipe_p4_sent),
      .pipe_p4_core     (pipe_p4_core),
      .pipe_p4_join     (pipe_p4_join),
      .pipe_p4_join_mshr(pipe_p4_join_mshr),
      .arb_pick_mshr    (arb_pick_mshr),
      .joiners_left     (joiners_left),
      .join_last_send   (join_last_send),
      .cur_src_flat     (cur_src_flat),
      .cur_src_hot      (cur_src_hot),
      .rd_crit          (mshr_rd_crit),
      .rd_txn           (mshr_rd_txn),
      .rd_tracker       (mshr_rd_tracker),
      .mshr_join_ok     (join_ok)
  );

  // RETIREMENT
  wire p4_sent_evt = pipe_p4_mshr_v && pipe_p4_sent;
  wire p4_inst_evt = pipe_p4_mshr_v && pipe_p4_installed;
  wire retire = pipe_p4_mshr_v && (pipe_p4_retire ||
      (p4_inst_evt && (sent_q[pipe_p4_mshr] || quiet[pipe_p4_mshr])) ||
      (p4_sent_evt && join_last_send && installed_q[pipe_p4_mshr]));
  wire [CL2_MSHR_W-1:0] retire_idx = pipe_p4_mshr;

  assign mshr_retire = retire;

  // Entries counted free exclude the one allocated this cycle, so the
  // registered eligibility never promises an entry twice.
  wire [CL2_MSHR_W:0] free_cnt_next = free_cnt_q + {{CL2_MSHR_W{1'b0}}, retire} -
      {{CL2_MSHR_W{1'b0}}, pipe_p0_alloc};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_cnt_q <= MSHRS[CL2_MSHR_W:0];
    end else begin
      free_cnt_q <= free_cnt_next;
    end
  end

  // The late retire and allocation only select between counts compared from
  // the register. An allocation always finds an entry free.
  wire free_two = free_cnt_q > {{CL2_MSHR_W{1'b0}}, 1'b1};

  assign mshr_free_ok = retire || (pipe_p0_alloc ? free_two : free_v);

  // FORWARDING
  // A fill with joined requesters is answered from the line buffer, and a
  // join in this cycle wins over the forward. Each entry is qualified from
  // its own state, so the R beat's index only selects.
  wire fwd_fill_sent;
  reg [MSHRS-1:0] r_bit;  // entry of the R beat

  always @(*) begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      r_bit[i] = (axm_r_mshr == i[CL2_MSHR_W-1:0]);
    end
  end

  wire [MSHRS-1:0] p4_join_bit = pipe_p4_join ?
      ({{(MSHRS - 1) {1'b0}}, 1'b1} << pipe_p4_join_mshr) : {MSHRS{1'b0}};
  wire [MSHRS-1:0] fill_ready = valid_q & miss_q & pin_q & ~sent_q & ~got0_q & ~got1_q &
      ~inpipe_q & from_core & ~amo_vec & ~joiners_left & ~p4_join_bit;

  cl2_mshr_fwd #(
      .BANKS(BANKS),
      .SETS (SETS),
      .MSHRS(MSHRS)
  ) u_fwd (
      .clk                (clk),
      .rst_n              (rst_n),
      .src_flat           (src_flat),
      .txn_flat           (txn_flat),
      .trk_flat           (trk_flat),
      .crit_vec           (crit_q),
      .line_flat          (line_flat),
      .opcode_flat        (opcode_flat),
      .fill_ready         (fill_ready),
      .sfwd_hold          (behind_q & reader_vec),
      .axm_r_valid        (axm_r_valid),
      .axm_r_mshr         (axm_r_mshr),
      .axm_r_bit          (r_bit),
      .axm_r_half         (axm_r_half),
      .axm_r_last         (axm_r_last),
      .axm_r_err          (axm_r_err),
      .axm_r_data         (axm_r_data),
      .rsp_fwd_ok         (rsp_fwd_ok),
      .rsp_sfwd_ok        (rsp_sfwd_ok),
      .arb_fwd_ok_vec     (arb_fwd_ok_vec[MSHRS-1:0]),
      .arb_fwd_own_vec    (arb_fwd_own_vec[MSHRS-1:0]),
      .arb_fwd_other_vec  (arb_fwd_other_vec[MSHRS-1:0]),
      .xbar_req_valid     (xbar_req_valid),
      .xbar_req_src       (xbar_req_src),
      .pipe_p3_sfwd       (pipe_p3_sfwd),
      .pipe_p3_sfwd_idx   (pipe_p3_sfwd_idx),
      .pipe_p4_sfwd       (pipe_p4_sfwd),
      .pipe_p4_sfwd_idx   (pipe_p4_sfwd_idx),
      .pipe_p4_sfwd_opcode(pipe_p4_sfwd_opcode),
      .pipe_p4_sfwd_data  (pipe_p4_sfwd_data),
      .fwd_armed          (fwd_armed),
      .fwd_mshr           (fwd_mshr),
      .fwd_fill_sent      (fwd_fill_sent),
      .mshr_fwd_query_dest(mshr_fwd_query_dest),
      .mshr_fwd_resv      (mshr_fwd_resv),
      .mshr_fwd_cancel    (mshr_fwd_cancel),
      .mshr_fwd_go        (mshr_fwd_go),
      .mshr_fwd_port_go   (mshr_fwd_port_go),
      .mshr_fwd_data0     (mshr_fwd_data0),
      .mshr_fwd_data1     (mshr_fwd_data1),
      .mshr_fwd_dest      (mshr_fwd_dest),
      .mshr_fwd_txn       (mshr_fwd_txn),
      .mshr_fwd_tracker   (mshr_fwd_tracker),
      .mshr_fwd_crit      (mshr_fwd_crit),
      .mshr_fwd_line      (mshr_fwd_line),
      .mshr_fwd_opcode    (mshr_fwd_opcode),
      .mshr_sfwd_opcode   (mshr_sfwd_opcode),
      .mshr_sfwd_ok       (mshr_sfwd_ok),
      .mshr_sfwd_resv     (mshr_sfwd_resv)
  );

  // AXI READ AND FILL BEATS
  // A read deferred at P4, and a read loaded into the AR register from P3 or
  // from the deferred set, reach the entry flops a cycle late, which keeps
  // the P4 outcome and pipe_p3_ar off them. The flops are read through
  // ar_need and ar_done, which already include those late updates, so the
  // pick and the state out see the same values as an update in place.
  wire ar_load_need;
  wire [CL2_MSHR_W-1:0] ar_pick;
  reg defer_p5;
  reg defer_ok_p5;
  reg [CL2_MSHR_W-1:0] defer_mshr_p5;
  reg ar_loaded_q;  // the AR register took a read in the last cycle
  wire [MSHRS-1:0] defer_bit = (defer_p5 && defer_ok_p5) ?
      ({{(MSHRS - 1) {1'b0}}, 1'b1} << defer_mshr_p5) : {MSHRS{1'b0}};
  wire [MSHRS-1:0] loaded_bit = ar_loaded_q ?
      ({{(MSHRS - 1) {1'b0}}, 1'b1} << bank_ar_mshr) : {MSHRS{1'b0}};
  wire [MSHRS-1:0] ar_need = (ar_need_q | (defer_bit & valid_q)) & ~loaded_bit;
  wire [MSHRS-1:0] ar_done = ar_done_q | loaded_bit;
  wire defer_ok_p4 = pipe_p4_mshr_v && !ar_done[pipe_p4_mshr] &&
      !(ar_load_need && (ar_pick == pipe_p4_mshr));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      defer_p5    <= 1'b0;
      defer_ok_p5 <= 1'b0;
      ar_loaded_q <= 1'b0;
    end else begin
      defer_p5    <= pipe_p4_ar_defer;
      defer_ok_p5 <= defer_ok_p4;
      ar_loaded_q <= pipe_p3_ar || ar_load_need;
    end
  end

  always @(posedge clk) begin
    defer_mshr_p5 <= pipe_p4_mshr;
  end

  cl2_mshr_ar #(
      .BANKS(BANKS),
      .SETS (SETS),
      .MSHRS(MSHRS)
  ) u_ar (
      .clk               (clk),
      .rst_n             (rst_n),
      .line_flat         (line_flat),
      .crit_vec          (crit_q),
      .ar_need           (ar_need),
      .fill_err          (ferr_q),
      .pipe_p3_ar        (pipe_p3_ar),
      .pipe_p3_ar_mshr   (pipe_p3_ar_mshr),
      .pipe_p3_ar_line   (pipe_p3_ar_line),
      .pipe_p3_ar_half   (pipe_p3_ar_half),
      .ar_load_need      (ar_load_need),
      .ar_pick           (ar_pick),
      .mshr_ar_free      (mshr_ar_free),
      .bank_ar_valid     (bank_ar_valid),
      .bank_ar_line      (bank_ar_line),
      .bank_ar_half      (bank_ar_half),
      .bank_ar_mshr      (bank_ar_mshr),
      .axm_ar_ready      (axm_ar_ready),
      .axm_r_valid       (axm_r_valid),
      .axm_r_mshr        (axm_r_mshr),
      .axm_r_bit         (r_bit),
      .axm_r_half        (axm_r_half),
      .axm_r_last        (axm_r_last),
      .axm_r_err         (axm_r_err),
      .axm_r_data        (axm_r_data),
      .mshr_lba_we       (mshr_lba_we),
      .mshr_lba_waddr    (mshr_lba_waddr),
      .mshr_lba_wdata    (mshr_lba_wdata),
      .mshr_fill_err     (mshr_fill_err),
      .mshr_fill_err_line(mshr_fill_err_line)
  );

  // WAKE-UPS
  wire [MSHRS-1:0] wake_victim;
  wire [MSHRS-1:0] wake_way;
  wire [MSHRS-1:0] way_unneeded;
  wire [MSHRS-1:0] wake_pred;

  cl2_mshr_wake #(
      .BANKS(BANKS),
      .SETS (SETS),
      .MSHRS(MSHRS)
  ) u_wake (
      .wait_victim_vec (wait_v_q),
      .wait_take_vec   (wait_t_q),
      .wait_way_vec    (wait_w_q),
      .wait_mshr_vec   (wait_m_q),
      .wait_victim_flat(wait_vi_flat),
      .wait_mshr_flat  (wait_mi_flat),
      .line_flat       (line_flat),
      .pin_vec         (pin_q),
      .fill_done_vec   (fill_done),
      .fill_err_vec    (ferr_q),
      .retire          (retire),
      .retire_idx      (retire_idx),
      .vic_valid       (vic_valid),
      .vic_takeable    (vic_takeable),
      .vic_retire      (vic_retire),
      .ctl_mask_write  (ctl_mask_write),
      .wake_victim     (wake_victim),
      .wake_way        (wake_way),
      .way_unneeded    (way_unneeded),
      .wake_pred       (wake_pred)
  );

  // READERS WAITING IN THE CHAIN
  // A ReadShared that chains marks every entry ahead of it in its line's
  // chain. It stays behind them until they retire, so a mark is only
  // cleared with its entry.
  wire reader_chains = pipe_p4_mshr_v && pipe_p4_wait_mshr && reader_vec[pipe_p4_mshr];
  reg [MSHRS-1:0] ahead;

  always @(*) begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      ahead[i] = linked_q[i] && (line_flat[i*CL2_LA_W+:CL2_LA_W] == pipe_p4_line);
    end
  end

  // ENTRY UPDATE
  // Level rules come first and event updates after them, so an event in the
  // same cycle wins. Retirement and allocation clear the whole entry last.
  reg [MSHRS-1:0] valid_d, inpipe_d, linked_d, tail_d, wait_m_d, wait_v_d, wait_w_d;
  reg [MSHRS-1:0] replay_d, miss_d, pin_d, ar_need_d, ar_done_d, got0_d, got1_d;
  reg [MSHRS-1:0] ferr_d, lbsel_d, installed_d, sent_d, wait_t_d, vsrc_d;
  reg [MSHRS-1:0] lbhit_d, fdec_d;
  reg [MSHRS-1:0] rmw_wait_d, rmw_ready_d, rmw_nowr_d, behind_d;

  wire [MSHRS-1:0] retire_bit = retire ?
      ({{(MSHRS - 1) {1'b0}}, 1'b1} << retire_idx) : {MSHRS{1'b0}};
  wire [MSHRS-1:0] alloc_bit = pipe_p0_alloc ?
      ({{(MSHRS - 1) {1'b0}}, 1'b1} << pipe_p0_alloc_mshr) : {MSHRS{1'b0}};
  wire [MSHRS-1:0] keep = ~(retire_bit | alloc_bit);

  always @(*) begin
    valid_d     = valid_q;
    inpipe_d    = inpipe_q;
    linked_d    = linked_q;
    tail_d      = tail_q;
    wait_m_d    = wait_m_q & ~wake_pred;
    wait_v_d    = wait_v_q & ~wake_victim;
    wait_w_d    = wait_w_q & ~wake_way & ~way_unneeded;
    replay_d    = ((replay_q | wake_victim | wake_way) & ~way_unneeded) | wake_pred;
    miss_d      = miss_q;
    pin_d       = pin_q;
    ar_need_d   = ar_need;
    ar_done_d   = ar_done;
    got0_d      = got0_q;
    got1_d      = got1_q;
    ferr_d      = ferr_q;
    fdec_d      = fdec_q;
    lbsel_d     = lbsel_q;
    installed_d = installed_q | way_unneeded;
    sent_d      = sent_q;
    first_d     = first_q;
    wait_t_d    = wait_t_q & ~wake_victim;
    vsrc_d      = vsrc_q;
    lbhit_d     = lbhit_q;
    rmw_wait_d  = rmw_wait_q;
    rmw_ready_d = rmw_ready_q;
    rmw_nowr_d  = rmw_nowr_q;
    behind_d    = behind_q | (ahead & {MSHRS{reader_chains}});

    // snoops finished
    if (snp_done_v && !snp_done_idx[CL2_MSHR_W]) begin
      replay_d[snp_done_idx[CL2_MSHR_W-1:0]] = 1'b1;
    end

    // fill beats
    if (axm_r_valid) begin
      if (axm_r_half) begin
        got1_d = got1_d | r_bit;
      end else begin
        got0_d = got0_d | r_bit;
      end
      if (axm_r_err) begin
        ferr_d = ferr_d | r_bit;
      end
      if (axm_r_err && axm_r_dec) begin
        fdec_d = fdec_d | r_bit;
      end
    end
    if (fwd_fill_sent) begin
      sent_d[fwd_mshr]  = 1'b1;
      first_d[fwd_mshr] = 1'b1;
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
        if (join_last_send) begin
          sent_d[pipe_p4_mshr] = 1'b1;
        end
      end
    end

    // retirement and allocation
    valid_d     = (valid_d & keep) | alloc_bit;
    inpipe_d    = (inpipe_d & keep) | alloc_bit;
    linked_d    = linked_d & keep;
    tail_d      = tail_d & keep;
    wait_m_d    = wait_m_d & keep;
    wait_v_d    = wait_v_d & keep;
    wait_w_d    = wait_w_d & keep;
    replay_d    = replay_d & keep;
    miss_d      = miss_d & keep;
    pin_d       = pin_d & keep;
    ar_need_d   = ar_need_d & keep;
    ar_done_d   = ar_done_d & keep;
    got0_d      = got0_d & keep;
    got1_d      = got1_d & keep;
    ferr_d      = ferr_d & keep;
    fdec_d      = fdec_d & keep;
    lbsel_d     = lbsel_d & keep;
    installed_d = installed_d & keep;
    sent_d      = sent_d & keep;
    first_d     = first_d & keep;
    wait_t_d    = wait_t_d & keep;
    vsrc_d      = vsrc_d & keep;
    lbhit_d     = lbhit_d & keep;
    rmw_wait_d  = rmw_wait_d & keep;
    rmw_ready_d = rmw_ready_d & keep;
    rmw_nowr_d  = rmw_nowr_d & keep;
    behind_d    = behind_d & keep;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q     <= {MSHRS{1'b0}};
      inpipe_q    <= {MSHRS{1'b0}};
      linked_q    <= {MSHRS{1'b0}};
      tail_q      <= {MSHRS{1'b0}};
      wait_m_q    <= {MSHRS{1'b0}};
      wait_v_q    <= {MSHRS{1'b0}};
      wait_w_q    <= {MSHRS{1'b0}};
      replay_q    <= {MSHRS{1'b0}};
      miss_q      <= {MSHRS{1'b0}};
      pin_q       <= {MSHRS{1'b0}};
      ar_need_q   <= {MSHRS{1'b0}};
      ar_done_q   <= {MSHRS{1'b0}};
      got0_q      <= {MSHRS{1'b0}};
      got1_q      <= {MSHRS{1'b0}};
      ferr_q      <= {MSHRS{1'b0}};
      fdec_q      <= {MSHRS{1'b0}};
      lbsel_q     <= {MSHRS{1'b0}};
      installed_q <= {MSHRS{1'b0}};
      sent_q      <= {MSHRS{1'b0}};
      first_q     <= {MSHRS{1'b0}};
      wait_t_q    <= {MSHRS{1'b0}};
      vsrc_q      <= {MSHRS{1'b0}};
      lbhit_q     <= {MSHRS{1'b0}};
      rmw_wait_q  <= {MSHRS{1'b0}};
      rmw_ready_q <= {MSHRS{1'b0}};
      rmw_nowr_q  <= {MSHRS{1'b0}};
      behind_q    <= {MSHRS{1'b0}};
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
      fdec_q      <= fdec_d;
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
      behind_q    <= behind_d;
    end
  end

  // P0 READ
  assign mshr_rd_line     = line_flat[arb_pick_mshr*CL2_LA_W+:CL2_LA_W];
  assign mshr_rd_opcode   = opcode_flat[arb_pick_mshr*CL2_REQ_OP_W+:CL2_REQ_OP_W];
  assign mshr_rd_src      = cur_src_flat[arb_pick_mshr*CL2_SRC_W+:CL2_SRC_W];
  assign mshr_rd_way      = way_flat[arb_pick_mshr*CL2_WAY_W+:CL2_WAY_W];
  assign mshr_rd_lbsel    = lbsel_q[arb_pick_mshr];
  assign mshr_rd_fill_err = ferr_q[arb_pick_mshr];
  assign mshr_rd_fill_dec = fdec_q[arb_pick_mshr];
  assign mshr_rd_vsrc     = vsrc_q[arb_pick_mshr] && !rmw_ready_q[arb_pick_mshr];
  assign mshr_rd_nowrite  = rmw_ready_q[arb_pick_mshr] && rmw_nowr_q[arb_pick_mshr];
  assign mshr_rd_rmw      = rmw_ready_q[arb_pick_mshr];
  assign mshr_rd_victim   = wait_vi_flat[arb_pick_mshr*CL2_VICTIM_W+:CL2_VICTIM_W];
  assign mshr_rd_lbhit    = lbhit_q[arb_pick_mshr];
  assign mshr_rd_mnt      = src_flat[arb_pick_mshr*CL2_SRC_W+:CL2_SRC_W] == SRC_MNT;
  assign mshr_rd_linked   = linked_q[arb_pick_mshr];

  // WORK OFFERED
  // A snooping hit whose line is in the line buffer completes as a send, so
  // the arbiter keeps installs off that line buffer's read port. A prefetch
  // retires at its install, or with a silent send after a failed fill that
  // had no way.
  wire [MSHRS-1:0] idle = valid_q & ~inpipe_q;
  wire [MSHRS-1:0] want_replay = idle & replay_q & ~lbhit_q;
  wire [MSHRS-1:0] want_send = (idle & replay_q & lbhit_q) |
      (idle & ~replay_q & miss_q & fill_done & ~sent_q & ~vsrc_q & (pin_q | installed_q) &
      ~(quiet & pin_q) & ~(rmw_vec & ~ferr_q));
  wire [MSHRS-1:0] want_install = (idle & ~replay_q & miss_q & fill_done & pin_q & ~installed_q) |
      (idle & rmw_ready_q);

  // STATE OUT
  // Entries from MSHRS up to CL2_MSHRS do not exist and read as zero.
  localparam integer SPARE = CL2_MSHRS - MSHRS;
  localparam integer VECTORS = 17;
  wire [VECTORS*MSHRS-1:0] vectors = {
    behind_q,
    mnt_vec,
    (rmw_vec & valid_q) | mnt_vec,
    want_replay,
    want_send,
    want_install,
    lbsel_q,
    valid_q,
    linked_q,
    tail_q,
    pin_q,
    miss_q,
    first_q,
    installed_q,
    inpipe_q,
    ar_done | ar_need,
    join_ok
  };
  wire [VECTORS*CL2_MSHRS-1:0] vectors_out;

  generate
    if (SPARE > 0) begin : g_spare
      genvar f;
      for (f = 0; f < VECTORS; f = f + 1) begin : g_vector
        assign vectors_out[f*CL2_MSHRS+:CL2_MSHRS] = {{SPARE{1'b0}}, vectors[f*MSHRS+:MSHRS]};
      end
      assign mshr_line_flat    = {{(SPARE * CL2_LA_W) {1'b0}}, line_flat};
      assign mshr_pin_way_flat = {{(SPARE * CL2_WAY_W) {1'b0}}, way_flat};
      assign mshr_src_flat     = {{(SPARE * CL2_SRC_W) {1'b0}}, cur_src_flat};
      assign mshr_src_hot      = {{(SPARE * CL2_NSRC) {1'b0}}, cur_src_hot};
    end else begin : g_full
      assign vectors_out       = vectors;
      assign mshr_line_flat    = line_flat;
      assign mshr_pin_way_flat = way_flat;
      assign mshr_src_flat     = cur_src_flat;
      assign mshr_src_hot      = cur_src_hot;
    end
  endgenerate

  assign {mshr_reader_wait, mshr_mnt, mshr_mrg, mshr_want_replay, mshr_want_send,
          mshr_want_install, mshr_lbsel, mshr_valid, mshr_linked, mshr_tail, mshr_pin_v,
          mshr_miss, mshr_sent, mshr_installed, mshr_inpipe, mshr_ar_done,
          mshr_join_ok} = vectors_out;

endmodule
