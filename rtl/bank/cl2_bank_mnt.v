// P4 decision for maintenance operations: scrub, clean and clean-and-invalidate.
module cl2_bank_mnt (
    mnt_v_p4,
    mnt_new_p4,
    mnt_op_p4,
    mnt_abort_p4,
    mnt_hold_p4,
    hit_p4,
    hdir_p4,
    pinned_p4,
    busy_p4,
    vic_hit_p4,
    vic_set_p4,
    vic_any_free,
    wake_now_p4,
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
    mnt_inval,
    mnt_dir_we,
    mnt_dir
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // OPERATION AT P4
  input wire mnt_v_p4;
  input wire mnt_new_p4;
  input wire [CL2_MOP_W-1:0] mnt_op_p4;
  input wire mnt_abort_p4;  // a by-way operation met a younger operation of its set
  input wire mnt_hold_p4;  // a line of the set waits for a directory repair

  // LINE STATE
  input wire hit_p4;
  input wire [CL2_DIR_W-1:0] hdir_p4;
  input wire pinned_p4;  // the hit way is pinned by another MSHR
  input wire busy_p4;  // another MSHR is at work on the line
  input wire vic_hit_p4;  // a victim entry holds the line
  input wire vic_set_p4;  // a victim entry of the set is still writing
  input wire vic_any_free;
  input wire wake_now_p4;

  // OUTCOMES
  output wire mnt_done;  // finished, the MSHR retires
  output wire mnt_chain;
  output wire mnt_wait_victim;  // waits for the victim entry of its line or set
  output wire mnt_wait_set;  // the victim entry waited for is one of the set
  output wire mnt_wait_way;
  output wire mnt_replay;
  output wire mnt_snoop;
  output wire [CL2_NCORE-1:0] mnt_snp_targets;
  output wire [CL2_SNP_OP_W-1:0] mnt_snp_opcode;
  output wire mnt_scrub;  // the line goes into the merge path
  output wire mnt_vic;  // a victim entry takes the line
  output wire mnt_vic_dirty;
  output wire mnt_inval;  // tag and directory entry cleared
  output wire mnt_dir_we;
  output wire [CL2_DIR_W-1:0] mnt_dir;

  // KIND
  wire op_scrub = mnt_op_p4 == CL2_MOP_SCRUB_WAY;
  wire op_inv = (mnt_op_p4 == CL2_MOP_CLEAN_INV_ADDR) || (mnt_op_p4 == CL2_MOP_CLEAN_INV_WAY);
  wire op_way = (mnt_op_p4 == CL2_MOP_CLEAN_WAY) || (mnt_op_p4 == CL2_MOP_CLEAN_INV_WAY);

  // DIRECTORY STATE
  wire [CL2_NCORE-1:0] sharers = hdir_p4[CL2_DIR_SHARER_LSB+:CL2_NCORE];
  wire owner_v = hdir_p4[CL2_DIR_OWNER_V];
  wire [CL2_NCORE-1:0] owner_bit = owner_v ?
      ({{(CL2_NCORE - 1) {1'b0}}, 1'b1} << hdir_p4[CL2_DIR_OWNER_LSB+:CL2_CORE_W]) :
      {CL2_NCORE{1'b0}};
  wire [CL2_NCORE-1:0] holders = sharers | owner_bit;
  wire dirty = hdir_p4[CL2_DIR_DIRTY];

  // OUTCOME
  // A scrub never waits. A line that another unit is working on, or that an
  // L1 owns and may write back at any time, is passed over.
  wire held = mnt_v_p4 && !mnt_abort_p4 && mnt_hold_p4 && !(mnt_new_p4 && busy_p4);
  wire go = mnt_v_p4 && !mnt_abort_p4 && !held;
  wire chained = go && mnt_new_p4 && busy_p4;
  wire at_victim = go && !chained && vic_hit_p4;
  wire set_wait = go && !chained && !vic_hit_p4 && op_way && vic_set_p4;
  wire clear = go && !chained && !vic_hit_p4 && !(op_way && vic_set_p4);
  wire present = clear && hit_p4 && !pinned_p4;
  wire blocked = clear && hit_p4 && pinned_p4;
  wire need_snoop = op_inv ? |holders : owner_v;
  wire need_write = op_inv || dirty;
  wire no_entry = need_write && !vic_any_free;

  assign mnt_scrub = present && op_scrub && !owner_v;
  assign mnt_snoop = present && !op_scrub && need_snoop;
  assign mnt_vic = present && !op_scrub && !need_snoop && need_write && vic_any_free;
  assign mnt_vic_dirty = dirty;
  assign mnt_inval = mnt_vic && op_inv;
  assign mnt_chain = chained && !op_scrub;
  assign mnt_wait_victim = ((at_victim || set_wait) && !op_scrub) || mnt_vic;
  assign mnt_wait_set = set_wait && !op_scrub;
  assign mnt_wait_way = ((blocked || (present && !op_scrub && !need_snoop && no_entry)) &&
      !op_scrub) && !wake_now_p4;
  assign mnt_replay = (mnt_v_p4 && mnt_abort_p4) || held || (((blocked && !op_scrub) ||
      (present && !op_scrub && !need_snoop && no_entry)) && wake_now_p4);
  assign mnt_done = (go && op_scrub && !mnt_scrub) ||
      (clear && !op_scrub && !hit_p4) ||
      (present && !op_scrub && !need_snoop && !need_write);

  // SNOOPS AND DIRECTORY
  assign mnt_snp_targets = op_inv ? holders : owner_bit;
  assign mnt_snp_opcode = op_inv ? CL2_SNP_INVALIDATE : CL2_SNP_SHARED;
  assign mnt_dir_we = mnt_vic;
  assign mnt_dir = op_inv ? {CL2_DIR_W{1'b0}} : (hdir_p4 & ~({{(CL2_DIR_W - 1) {1'b0}}, 1'b1} <<
      CL2_DIR_DIRTY));

endmodule
