// Tag, directory and pLRU hint write rows of the bank pipeline at P4.
module cl2_pipe_write #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512
) (
    v_p4,
    in_p4,
    fix_p4,
    mntq_p4,
    ferr_p4,
    lbhit_p4,
    line_p4,
    way_p4,
    src_p4,
    dfin_p4,
    set_eq_p3,
    hit_p4,
    hit_way_p4,
    hdir_p4,
    drow_p4,
    lb_uncorr_hit_p4,
    dec_grant,
    dec_grant_dir,
    mnt_inval,
    mnt_dir_we,
    mnt_dir,
    srp_go_p4,
    srp_dir_we_p4,
    srp_dir_p4,
    srp_sfwd_p4,
    plru_touched_p4,
    clear_p3,
    touch_way_p4,
    tag_we_p4,
    tag_way_p4,
    tag_entry_p4,
    tag_ins_entry_p4,
    dir_we_p4,
    dir_wrow_p4,
    hint_we_p4,
    hint_early_we_p4,
    hint_wrow_p4
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  /* verilator lint_off UNUSEDSIGNAL */  // the bank hash ignores bank bits above the bank count
  `include "cl2_defs.vh"
  `include "cl2_geom.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TAGE_W = CL2_TAG_W + 1;
  localparam integer DROW_W = CL2_WAYS * CL2_DIR_W;
  localparam integer HROW_W = CL2_WAY_W + CL2_PLRU_W;

  // OPERATION AT P4
  input wire v_p4;
  input wire in_p4;  // install
  input wire fix_p4;  // directory repair
  input wire mntq_p4;  // any operation of a maintenance MSHR
  input wire ferr_p4;
  input wire lbhit_p4;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CL2_LA_W-1:0] line_p4;  // only the tag is written
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CL2_WAY_W-1:0] way_p4;
  input wire [CL2_SRC_W-1:0] src_p4;
  input wire [CL2_DIR_W-1:0] dfin_p4;
  input wire set_eq_p3;

  // LINE STATE
  input wire hit_p4;
  input wire [CL2_WAY_W-1:0] hit_way_p4;
  input wire [CL2_DIR_W-1:0] hdir_p4;
  input wire [DROW_W-1:0] drow_p4;
  input wire lb_uncorr_hit_p4;

  // DECISIONS
  input wire dec_grant;
  input wire [CL2_DIR_W-1:0] dec_grant_dir;
  input wire mnt_inval;
  input wire mnt_dir_we;
  input wire [CL2_DIR_W-1:0] mnt_dir;
  input wire srp_go_p4;
  input wire srp_dir_we_p4;
  input wire [CL2_DIR_W-1:0] srp_dir_p4;
  input wire srp_sfwd_p4;
  input wire [CL2_PLRU_W-1:0] plru_touched_p4;

  // ROW WRITES
  output wire [CL2_WAYS-1:0] clear_p3;
  output wire [CL2_WAY_W-1:0] touch_way_p4;
  output wire tag_we_p4;
  output wire [CL2_WAY_W-1:0] tag_way_p4;
  output wire [TAGE_W-1:0] tag_entry_p4;
  output wire [TAGE_W-1:0] tag_ins_entry_p4;
  output wire dir_we_p4;
  output wire [DROW_W-1:0] dir_wrow_p4;
  output wire hint_we_p4;
  output wire hint_early_we_p4;
  output wire [HROW_W-1:0] hint_wrow_p4;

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

  function [CL2_DIR_W-1:0] drop_holder;
    input [CL2_DIR_W-1:0] entry;
    input [CL2_CORE_W-1:0] core;
    reg [CL2_DIR_W-1:0] result;
    begin
      result = entry;
      result[CL2_DIR_SHARER_LSB+:CL2_NCORE] = entry[CL2_DIR_SHARER_LSB+:CL2_NCORE] &
          ~({{(CL2_NCORE - 1) {1'b0}}, 1'b1} << core);
      if (entry[CL2_DIR_OWNER_LSB+:CL2_CORE_W] == core) begin
        result[CL2_DIR_OWNER_V] = 1'b0;
      end
      drop_holder = result;
    end
  endfunction

  wire [CL2_CORE_W-1:0] core_p4 = src_p4[CL2_CORE_W-1:0];
  wire core_src_p4 = (src_p4 < CL2_SRC_IO);

  // CLEARED WAY AT P3
  // The compare uses the row with the install at P4 only. A tag cleared by
  // the maintenance operation at P4 in this cycle masks its way afterwards,
  // so the late maintenance outcome does not pass through the compare.
  assign clear_p3 = (mnt_inval && set_eq_p3) ?
      ({{(CL2_WAYS - 1) {1'b0}}, 1'b1} << hit_way_p4) : {CL2_WAYS{1'b0}};

  // TAG ROW
  // The install of a scrub result writes data only, because the directory
  // may have changed since the scrub read it.
  assign tag_ins_entry_p4 = {!ferr_p4, cl2_tag_of(line_p4)};
  assign tag_we_p4 = in_p4 || mnt_inval;
  assign tag_way_p4 = mnt_inval ? hit_way_p4 : way_p4;
  assign tag_entry_p4 = mnt_inval ? {TAGE_W{1'b0}} : tag_ins_entry_p4;

  // DIRECTORY ROW
  // A grant answered from line buffer B already knows its ECC result, so a
  // requester answered ECC_ERR is never recorded.
  wire fix_we_p4 = v_p4 && fix_p4 && hit_p4;
  wire lb_uncorr_p4 = lbhit_p4 && lb_uncorr_hit_p4 && core_src_p4;
  wire [CL2_DIR_W-1:0] grant_dir_p4 = lb_uncorr_p4 ? drop_holder(
      dec_grant_dir, core_p4
  ) : dec_grant_dir;

  assign dir_we_p4 = (in_p4 && !mntq_p4) || dec_grant || mnt_dir_we || fix_we_p4 ||
      (srp_go_p4 && srp_dir_we_p4);
  assign dir_wrow_p4 = in_p4 ? put_dir(
      drow_p4, way_p4, ferr_p4 ? {CL2_DIR_W{1'b0}} : dfin_p4
  ) : dec_grant ? put_dir(
      drow_p4, hit_way_p4, grant_dir_p4
  ) : fix_we_p4 ? put_dir(
      drow_p4, hit_way_p4, drop_holder(hdir_p4, core_p4)
  ) : mnt_dir_we ? put_dir(
      drow_p4, hit_way_p4, mnt_dir
  ) : put_dir(
      drow_p4, hit_way_p4, srp_dir_p4
  );

  // HINT ROW
  assign touch_way_p4 = in_p4 ? way_p4 : hit_way_p4;
  assign hint_early_we_p4 = in_p4 && !ferr_p4 && !mntq_p4;
  assign hint_we_p4 = hint_early_we_p4 || dec_grant || srp_sfwd_p4;
  assign hint_wrow_p4 = {touch_way_p4, plru_touched_p4};

endmodule
