// P4 decision for requests: grant, snoop, chain, victim wait or miss.
module cl2_bank_decide #(
    parameter integer HAS_ATOMICS = 1
) (
    req_v_p4,
    req_new_p4,
    req_opcode_p4,
    req_src_p4,
    req_early_p4,
    req_early_way_p4,
    req_ar_p4,
    req_lbhit_p4,
    req_io_p4,
    req_pf_p4,
    req_unsupp_p4,
    req_misalign_p4,
    req_hold_p4,
    req_hold_miss_p4,
    hit_p4,
    hit_way_p4,
    hdir_p4,
    pins_p4,
    busy_p4,
    tail_join_ok_p4,
    reader_wait_p4,
    vic_hit_p4,
    vfix_p4,
    vic_takeable_p4,
    vic_any_free,
    vfound_p4,
    found_exact_p4,
    vvalid_p4,
    wake_now_p4,
    vic_retire,
    dec_amo,
    dec_rmw_miss,
    dec_drop,
    dec_amo_status,
    dec_rmw,
    dec_join,
    dec_chain,
    dec_wait_victim,
    dec_wait_take,
    dec_wait_way,
    dec_replay,
    dec_grant,
    dec_data,
    dec_upgrade,
    dec_snoop,
    dec_alloc,
    dec_noway,
    dec_evict,
    dec_take,
    dec_ar_defer,
    dec_early_use,
    dec_shared,
    dec_release,
    dec_grant_dir,
    dec_snp_targets,
    dec_snp_opcode
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // REQUEST AT P4
  input wire req_v_p4;  // a new request or a replay at P4
  input wire req_new_p4;
  input wire [CL2_REQ_OP_W-1:0] req_opcode_p4;
  input wire [CL2_SRC_W-1:0] req_src_p4;
  input wire req_early_p4;  // the predicted way was read at P3
  input wire [CL2_WAY_W-1:0] req_early_way_p4;
  input wire req_ar_p4;  // the AXI read went out at P3
  input wire req_lbhit_p4;  // the line is in the MSHR's line buffer
  input wire req_io_p4;  // I/O port, no L1 copy of its own
  input wire req_pf_p4;  // prefetch, no response
  input wire req_unsupp_p4;  // AMO operation above maxu, first pass only
  input wire req_misalign_p4;
  input wire req_hold_p4;  // the line waits for a directory repair
  input wire req_hold_miss_p4;  // a line of the set waits for a directory repair

  // TAGS, DIRECTORY AND PINS
  input wire hit_p4;
  input wire [CL2_WAY_W-1:0] hit_way_p4;
  input wire [CL2_DIR_W-1:0] hdir_p4;
  input wire [CL2_WAYS-1:0] pins_p4;

  // CHAIN AND VICTIM BUFFER
  input wire busy_p4;
  input wire tail_join_ok_p4;
  input wire reader_wait_p4;  // another ReadShared of the line waits behind this request
  input wire vic_hit_p4;
  input wire vfix_p4;
  input wire vic_takeable_p4;
  input wire vic_any_free;

  // VICTIM CHOICE FROM P3
  input wire vfound_p4;
  input wire found_exact_p4;
  input wire vvalid_p4;

  // WAKE-UP EVENTS
  input wire wake_now_p4;
  input wire vic_retire;

  // OUTCOMES
  output wire dec_amo;  // AMO answered at once without touching the line
  output wire [CL2_STATUS_W-1:0] dec_amo_status;
  output wire dec_rmw;  // AMO executed through the merge path
  output wire dec_rmw_miss;  // I/O write of a whole line merged into the way it allocates
  output wire dec_drop;  // prefetch of a line already here or on its way
  output wire dec_join;
  output wire dec_chain;
  output wire dec_wait_victim;
  output wire dec_wait_take;
  output wire dec_wait_way;
  output wire dec_replay;
  output wire dec_grant;
  output wire dec_data;
  output wire dec_upgrade;
  output wire dec_snoop;
  output wire dec_alloc;
  output wire dec_noway;
  output wire dec_evict;
  output wire dec_take;
  output wire dec_ar_defer;
  output wire dec_early_use;
  output wire dec_shared;
  output wire dec_release;  // the request gives its response slot back
  output wire [CL2_DIR_W-1:0] dec_grant_dir;
  output wire [CL2_NCORE-1:0] dec_snp_targets;
  output wire [CL2_SNP_OP_W-1:0] dec_snp_opcode;

  // DIRECTORY STATE OF THE HIT
  wire [CL2_CORE_W-1:0] core_p4 = req_src_p4[CL2_CORE_W-1:0];
  wire [CL2_NCORE-1:0] self_bit_p4 = req_io_p4 ? {CL2_NCORE{1'b0}} :
      ({{(CL2_NCORE - 1) {1'b0}}, 1'b1} << core_p4);
  wire [CL2_NCORE-1:0] sharers_p4 = hdir_p4[CL2_DIR_SHARER_LSB+:CL2_NCORE];
  wire owner_v_p4 = hdir_p4[CL2_DIR_OWNER_V];
  wire [CL2_CORE_W-1:0] owner_p4 = hdir_p4[CL2_DIR_OWNER_LSB+:CL2_CORE_W];
  wire [CL2_NCORE-1:0] owner_bit_p4 = owner_v_p4 ?
      ({{(CL2_NCORE - 1) {1'b0}}, 1'b1} << owner_p4) : {CL2_NCORE{1'b0}};
  wire [CL2_NCORE-1:0] others_p4 = (sharers_p4 | owner_bit_p4) & ~self_bit_p4;
  wire other_owner_p4 = owner_v_p4 && (req_io_p4 || (owner_p4 != core_p4));
  wire self_holds_p4 = |((sharers_p4 | owner_bit_p4) & self_bit_p4);
  wire dirty_p4 = hdir_p4[CL2_DIR_DIRTY];

  wire op_rs_p4 = (req_opcode_p4 == CL2_REQ_READ_SHARED);
  wire op_cu_p4 = (req_opcode_p4 == CL2_REQ_CLEAN_UNIQUE);
  wire op_amo_p4 = (req_opcode_p4 == CL2_REQ_AMO);
  wire op_io_write_p4 = req_io_p4 && !op_rs_p4;
  wire op_io_full_p4 = req_io_p4 && (req_opcode_p4 == CL2_REQ_READ_UNIQUE);
  wire op_rmw_p4 = op_amo_p4 || op_io_write_p4;
  wire upgrade_p4 = op_cu_p4 && self_holds_p4;
  wire [CL2_NCORE-1:0] holders_p4 = sharers_p4 | owner_bit_p4;
  wire need_snoop_p4 = op_rs_p4 ? other_owner_p4 : op_amo_p4 ? |holders_p4 : |others_p4;

  // AMO REFUSED AT ONCE
  // Without the AMO unit, or for an operation or address it cannot take,
  // the AMO is answered at its first P4 with no snoop and no fill.
  wire amo_now_p4 = (HAS_ATOMICS == 0) || req_unsupp_p4 || req_misalign_p4;

  // A reader granted while another reader waits in the chain is made a
  // sharer, so the next one is served without snooping it. An owner that
  // asks again keeps its line unchanged.
  // A ReadShared sending from its line buffer snooped an owner at its first
  // P4 and was decided shared there. It keeps that grant, because the owner
  // may have answered SnpRespI and left the directory without a holder.
  assign dec_shared = op_rs_p4 && (|others_p4 || ((req_lbhit_p4 || reader_wait_p4) && !owner_v_p4));

  // GRANT DIRECTORY ENTRY
  wire [CL2_DIR_W-1:0] owner_dir;

  assign owner_dir[CL2_DIR_OWNER_LSB+:CL2_CORE_W] = core_p4;
  assign owner_dir[CL2_DIR_OWNER_V] = 1'b1;
  assign owner_dir[CL2_DIR_SHARER_LSB+:CL2_NCORE] = {CL2_NCORE{1'b0}};
  assign owner_dir[CL2_DIR_DIRTY] = dirty_p4;

  // An I/O read leaves the directory as it found it.
  assign dec_grant_dir = req_io_p4 ? hdir_p4 : dec_shared ?
      (hdir_p4 | ({{(CL2_DIR_W - CL2_NCORE) {1'b0}}, self_bit_p4} << CL2_DIR_SHARER_LSB)) :
      owner_dir;

  // OUTCOME
  // A victim entry whose line is no longer in the tags hands its dirty data
  // to the miss once its back-invalidation is over. While the evicting miss
  // has not installed, the old tag still hits on its pinned way, so the miss
  // waits for that pin to go and never puts the line into a second way.
  wire vic_take_p4 = vic_hit_p4 && !vfix_p4 && !hit_p4 && vic_takeable_p4 && !op_io_full_p4;
  wire amo_refused_p4 = op_amo_p4 && !req_io_p4 && amo_now_p4;
  wire pf_here_p4 = req_pf_p4 && (hit_p4 || vic_hit_p4 || (req_new_p4 && busy_p4));
  wire special_p4 = amo_refused_p4 || pf_here_p4;
  wire clear_p4 = req_v_p4 && !special_p4 && !(req_new_p4 && busy_p4);
  wire behind_p4 = req_v_p4 && !special_p4 && req_new_p4 && busy_p4;
  // Only a hit that snoops, or a miss that may evict, can reach the core
  // that the repair takes out.
  wire held_p4 = clear_p4 &&
      ((hit_p4 && req_hold_p4 && need_snoop_p4) || (!hit_p4 && req_hold_miss_p4));
  wire vic_wait_p4 = clear_p4 && !held_p4 && vic_hit_p4 && !vic_take_p4;
  wire go_p4 = clear_p4 && !held_p4 && (!vic_hit_p4 || vic_take_p4);
  wire blocked_p4 = go_p4 && hit_p4 && pins_p4[hit_way_p4];
  wire hit_go_p4 = go_p4 && hit_p4 && !pins_p4[hit_way_p4];
  wire miss_p4 = go_p4 && !hit_p4;
  // No way at P3 while one is free now means only the conservative pins
  // were in the way, so the request replays at once.
  wire noway_retry_p4 = miss_p4 && !vfound_p4 && found_exact_p4;

  assign dec_amo = req_v_p4 && amo_refused_p4;
  assign dec_amo_status = ((HAS_ATOMICS == 0) || req_unsupp_p4) ? CL2_STATUS_UNSUPP :
      CL2_STATUS_BUS_ERR;
  // A whole-line I/O write needs no fill, so it merges at once into the
  // victim way it allocates.
  assign dec_rmw_miss = dec_alloc && op_io_full_p4;
  assign dec_drop = req_v_p4 && pf_here_p4;
  assign dec_join = behind_p4 && op_rs_p4 && (req_src_p4 < CL2_SRC_IO) && tail_join_ok_p4;
  assign dec_chain = behind_p4 && !dec_join;
  assign dec_snoop = hit_go_p4 && need_snoop_p4;
  assign dec_rmw = hit_go_p4 && !need_snoop_p4 && op_rmw_p4;
  assign dec_grant = hit_go_p4 && !need_snoop_p4 && !op_rmw_p4;
  assign dec_upgrade = dec_grant && upgrade_p4;
  assign dec_data = dec_grant && !upgrade_p4;
  assign dec_noway = miss_p4 && (!vfound_p4 || (vvalid_p4 && !vic_any_free));
  assign dec_alloc = miss_p4 && !dec_noway;
  assign dec_evict = dec_alloc && vvalid_p4;
  assign dec_take = dec_alloc && vic_take_p4;
  assign dec_wait_way = (blocked_p4 || dec_noway) && !wake_now_p4 && !noway_retry_p4;
  assign dec_wait_victim = vic_wait_p4 && !vic_retire;
  assign dec_wait_take = !hit_p4;
  assign dec_replay = ((blocked_p4 || dec_noway) && (wake_now_p4 || noway_retry_p4)) ||
      (vic_wait_p4 && vic_retire) || held_p4;
  assign dec_ar_defer = miss_p4 && !req_ar_p4 && !vic_take_p4 && !op_io_full_p4;
  assign dec_early_use = dec_data && !req_lbhit_p4 && req_early_p4 &&
      (req_early_way_p4 == hit_way_p4);
  assign dec_release = req_v_p4 && !dec_amo && !dec_grant && !dec_rmw && !dec_rmw_miss;

  // SNOOPS
  assign dec_snp_targets = op_rs_p4 ? owner_bit_p4 : op_amo_p4 ? holders_p4 : others_p4;
  assign dec_snp_opcode = op_rs_p4 ? CL2_SNP_SHARED : CL2_SNP_INVALIDATE;

endmodule
