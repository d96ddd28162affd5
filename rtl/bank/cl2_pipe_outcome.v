// P4 outcomes sent to the MSHR file, tracker, snoop engine and victim buffer.
module cl2_pipe_outcome (
    v_p4,
    req_p4,
    new_p4,
    send_p4,
    inst_p4,
    mnt_p4,
    in_p4,
    vsrc_p4,
    mshr_p4,
    stag_p4,
    src_p4,
    opcode_p4,
    sop_p4,
    line_p4,
    hdir_p4,
    hit_way_p4,
    vway_p4,
    vline_p4,
    vdirty_p4,
    vholders_p4,
    vic_hit_idx_p4,
    vic_free_idx,
    vset_idx_p4,
    dec_amo,
    dec_drop,
    dec_grant,
    dec_join,
    dec_chain,
    dec_wait_victim,
    dec_wait_take,
    dec_wait_way,
    dec_replay,
    dec_snoop,
    dec_alloc,
    dec_rmw,
    dec_noway,
    dec_take,
    dec_evict,
    dec_snp_targets,
    dec_snp_opcode,
    mnt_done,
    mnt_chain,
    mnt_wait_victim,
    mnt_wait_set,
    mnt_wait_way,
    mnt_replay,
    mnt_snoop,
    mnt_snp_targets,
    mnt_snp_opcode,
    mnt_scrub,
    mnt_vic,
    mnt_vic_dirty,
    srp_sfwd_p4,
    srp_vsnp_p4,
    srp_wb_vic_p4,
    pipe_p4_mshr_v,
    pipe_p4_mshr,
    pipe_p4_retire,
    pipe_p4_wait_mshr,
    pipe_p4_wait_victim,
    pipe_p4_victim,
    pipe_p4_wait_way,
    pipe_p4_replay,
    pipe_p4_pin,
    pipe_p4_miss,
    pipe_p4_way,
    pipe_p4_dir_final,
    pipe_p4_wait_take,
    pipe_p4_sent,
    pipe_p4_merge_data,
    pipe_p4_trk_act,
    pipe_p4_trk_free,
    pipe_p4_snp_new,
    pipe_p4_snp_idx,
    pipe_p4_snp_targets,
    pipe_p4_snp_opcode,
    pipe_p4_snp_line,
    pipe_p4_vic_alloc,
    pipe_p4_vic_line,
    pipe_p4_vic_holders,
    pipe_p4_vic_dirty,
    pipe_p4_vic_upd,
    pipe_p4_vic_upd_idx,
    pipe_p4_vic_drop
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [CL2_STAG_IDX_W-1:0] VIC_BASE = CL2_MSHRS[CL2_STAG_IDX_W-1:0];

  // OPERATION AT P4
  input wire v_p4;
  input wire req_p4;
  input wire new_p4;
  input wire send_p4;
  input wire inst_p4;
  input wire mnt_p4;
  input wire in_p4;  // install
  input wire vsrc_p4;  // the install takes its line from a victim entry
  input wire [CL2_MSHR_W-1:0] mshr_p4;
  input wire [CL2_MSHR_W-1:0] stag_p4;  // the tag's index within the MSHRs or the victims
  input wire [CL2_SRC_W-1:0] src_p4;
  input wire [CL2_REQ_OP_W-1:0] opcode_p4;
  input wire [CL2_SRSP_OP_W-1:0] sop_p4;
  input wire [CL2_LA_W-1:0] line_p4;

  // LINE STATE
  input wire [CL2_DIR_W-1:0] hdir_p4;
  input wire [CL2_WAY_W-1:0] hit_way_p4;
  input wire [CL2_WAY_W-1:0] vway_p4;
  input wire [CL2_LA_W-1:0] vline_p4;
  input wire vdirty_p4;
  input wire [CL2_NCORE-1:0] vholders_p4;
  input wire [CL2_VICTIM_W-1:0] vic_hit_idx_p4;
  input wire [CL2_VICTIM_W-1:0] vic_free_idx;
  input wire [CL2_VICTIM_W-1:0] vset_idx_p4;

  // REQUEST DECISION
  input wire dec_amo;
  input wire dec_drop;
  input wire dec_grant;
  input wire dec_join;
  input wire dec_chain;
  input wire dec_wait_victim;
  input wire dec_wait_take;
  input wire dec_wait_way;
  input wire dec_replay;
  input wire dec_snoop;
  input wire dec_alloc;
  input wire dec_rmw;
  input wire dec_noway;
  input wire dec_take;
  input wire dec_evict;
  input wire [CL2_NCORE-1:0] dec_snp_targets;
  input wire [CL2_SNP_OP_W-1:0] dec_snp_opcode;

  // MAINTENANCE DECISION
  input wire mnt_done;
  input wire mnt_chain;
  input wire mnt_wait_victim;
  input wire mnt_wait_set;
  input wire mnt_wait_way;
  input wire mnt_replay;
  input wire mnt_snoop;
  input wire [CL2_NCORE-1:0] mnt_snp_targets;
  input wire [CL2_SNP_OP_W-1:0] mnt_snp_opcode;
  input wire mnt_scrub;
  input wire mnt_vic;
  input wire mnt_vic_dirty;

  // SNOOP RESPONSE DECISION
  input wire srp_sfwd_p4;
  input wire srp_vsnp_p4;
  input wire srp_wb_vic_p4;

  // TO THE MSHR FILE
  output wire pipe_p4_mshr_v;
  output wire [CL2_MSHR_W-1:0] pipe_p4_mshr;
  output wire pipe_p4_retire;
  output wire pipe_p4_wait_mshr;
  output wire pipe_p4_wait_victim;
  output wire [CL2_VICTIM_W-1:0] pipe_p4_victim;
  output wire pipe_p4_wait_way;
  output wire pipe_p4_replay;
  output wire pipe_p4_pin;
  output wire pipe_p4_miss;
  output wire [CL2_WAY_W-1:0] pipe_p4_way;
  output wire [CL2_DIR_W-1:0] pipe_p4_dir_final;
  output wire pipe_p4_wait_take;
  output wire pipe_p4_sent;
  output wire pipe_p4_merge_data;

  // TO THE TRACKER
  output wire pipe_p4_trk_act;
  output wire pipe_p4_trk_free;

  // TO THE SNOOP ENGINE
  output wire pipe_p4_snp_new;
  output wire [CL2_STAG_IDX_W-1:0] pipe_p4_snp_idx;
  output wire [CL2_NCORE-1:0] pipe_p4_snp_targets;
  output wire [CL2_SNP_OP_W-1:0] pipe_p4_snp_opcode;
  output wire [CL2_LA_W-1:0] pipe_p4_snp_line;

  // TO THE VICTIM BUFFER
  output wire pipe_p4_vic_alloc;
  output wire [CL2_LA_W-1:0] pipe_p4_vic_line;
  output wire [CL2_NCORE-1:0] pipe_p4_vic_holders;
  output wire pipe_p4_vic_dirty;
  output wire pipe_p4_vic_upd;
  output wire [CL2_VICTIM_W-1:0] pipe_p4_vic_upd_idx;
  output wire pipe_p4_vic_drop;

  wire [CL2_MSHR_W-1:0] sidx_p4 = stag_p4;
  wire [CL2_CORE_W-1:0] core_p4 = src_p4[CL2_CORE_W-1:0];
  wire core_src_p4 = (src_p4 < CL2_SRC_IO);
  wire amo_p4 = opcode_p4 == CL2_REQ_AMO;
  wire sd_p4 = v_p4 && send_p4;

  // MSHR FILE
  // A line taken from a victim entry installs dirty with no L1 copy.
  wire [CL2_DIR_W-1:0] taken_dir = {{(CL2_DIR_W - 1) {1'b0}}, 1'b1} << CL2_DIR_DIRTY;
  wire [CL2_DIR_W-1:0] owner_clean_dir;

  assign owner_clean_dir[CL2_DIR_OWNER_LSB+:CL2_CORE_W] = core_p4;
  assign owner_clean_dir[CL2_DIR_OWNER_V] = core_src_p4;
  assign owner_clean_dir[CL2_DIR_SHARER_LSB+:CL2_NCORE] = {CL2_NCORE{1'b0}};
  assign owner_clean_dir[CL2_DIR_DIRTY] = 1'b0;

  // A forwarding snoop response retires the snooping MSHR.
  assign pipe_p4_mshr_v = (v_p4 && (req_p4 || send_p4 || inst_p4 || mnt_p4)) || srp_sfwd_p4;
  assign pipe_p4_mshr = srp_sfwd_p4 ? sidx_p4 : mshr_p4;
  assign pipe_p4_retire = dec_amo || dec_drop || dec_grant || dec_join || srp_sfwd_p4 || mnt_done;
  assign pipe_p4_wait_mshr = dec_chain || mnt_chain;
  assign pipe_p4_wait_victim = dec_wait_victim || mnt_wait_victim;
  assign pipe_p4_victim = !mnt_p4 ? vic_hit_idx_p4 : mnt_vic ? vic_free_idx :
      mnt_wait_set ? vset_idx_p4 : vic_hit_idx_p4;
  assign pipe_p4_wait_way = dec_wait_way || mnt_wait_way;
  assign pipe_p4_replay = dec_replay || mnt_replay;
  assign pipe_p4_pin = dec_snoop || dec_alloc || dec_rmw || mnt_snoop || mnt_scrub;
  assign pipe_p4_miss = dec_alloc || dec_noway;
  assign pipe_p4_way = dec_alloc ? vway_p4 : hit_way_p4;
  assign pipe_p4_dir_final = dec_take ? taken_dir : (dec_rmw || mnt_scrub) ? hdir_p4 :
      !amo_p4 ? owner_clean_dir : {CL2_DIR_W{1'b0}};
  assign pipe_p4_wait_take = dec_wait_take && !mnt_p4;
  assign pipe_p4_sent = sd_p4;
  assign pipe_p4_merge_data = (sop_p4 == CL2_SRSP_WRITEBACK);

  // TRACKER
  assign pipe_p4_trk_act = (dec_grant || (sd_p4 && !amo_p4)) && core_src_p4;
  assign pipe_p4_trk_free = v_p4 && req_p4 && new_p4 && amo_p4 && (src_p4 < CL2_SRC_IO);

  // SNOOP ENGINE
  wire msnp_p4 = dec_snoop || mnt_snoop;

  assign pipe_p4_snp_new = msnp_p4 || (dec_evict && |vholders_p4);
  assign pipe_p4_snp_idx = msnp_p4 ? {1'b0, mshr_p4} : (VIC_BASE | {3'd0, vic_free_idx});
  assign pipe_p4_snp_targets = dec_snoop ? dec_snp_targets : mnt_snoop ? mnt_snp_targets :
      vholders_p4;
  assign pipe_p4_snp_opcode = dec_snoop ? dec_snp_opcode : mnt_snoop ? mnt_snp_opcode :
      CL2_SNP_INVALIDATE;
  assign pipe_p4_snp_line = msnp_p4 ? line_p4 : vline_p4;

  // VICTIM BUFFER
  assign pipe_p4_vic_alloc = dec_evict || mnt_vic;
  assign pipe_p4_vic_line = mnt_vic ? line_p4 : vline_p4;
  assign pipe_p4_vic_holders = mnt_vic ? {CL2_NCORE{1'b0}} : vholders_p4;
  assign pipe_p4_vic_dirty = mnt_vic ? mnt_vic_dirty : vdirty_p4;
  assign pipe_p4_vic_upd = srp_vsnp_p4 || srp_wb_vic_p4;
  assign pipe_p4_vic_upd_idx = srp_vsnp_p4 ? stag_p4[CL2_VICTIM_W-1:0] : vic_hit_idx_p4;
  assign pipe_p4_vic_drop = in_p4 && vsrc_p4;

endmodule
