// P0 operation select and the P1 and P2 stage registers of the bank pipeline.
module cl2_pipe_issue #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512
) (
    clk,
    rst_n,
    cfg_bank_id,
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
    arb_pick_fix,
    fix_pick_line,
    fix_pick_core,
    arb_pick_mnt,
    mnt_op,
    mnt_line,
    mnt_set,
    mnt_way,
    mshr_free_idx,
    trk_free_idx,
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
    mshr_rd_vsrc,
    mshr_rd_victim,
    mshr_rd_lbhit,
    wb_rd_opcode,
    wb_rd_line,
    wb_rd_stag,
    wb_rd_txn,
    pick_drop,
    alloc_p0,
    alloc_trk_p0,
    v_p0,
    fix_p0,
    line_p0,
    crit_p0,
    opcode_p0,
    src_p0,
    txn_p0,
    v_p1,
    fix_p1,
    inst_p1,
    lbsel_p1,
    mshr_p1,
    line_p1,
    v_p2,
    mnt_p2,
    req_p2,
    fix_p2,
    new_p2,
    send_p2,
    inst_p2,
    srsp_p2,
    mayw_p2,
    lbhit_p2,
    mshr_p2,
    line_p2,
    crit_p2,
    opcode_p2,
    src_p2,
    txn_p2,
    trk_p2,
    way_p2,
    lbsel_p2,
    ferr_p2,
    fdec_p2,
    dfin_p2,
    vsrc_p2,
    vidx_p2,
    sop_p2,
    stag_p2,
    aun_p2,
    amis_p2,
    nwr_p2,
    rmwi_p2,
    mntq_p2,
    mop_p2,
    mway_p2,
    io_write_p2,
    part_p2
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
  input wire [CL2_BANK_ID_W-1:0] cfg_bank_id;

  // NEW REQUEST
  input wire xbar_req_valid;
  input wire [CL2_SRC_W-1:0] xbar_req_src;
  input wire [CL2_REQ_OP_W-1:0] xbar_req_opcode;
  input wire [CL2_PA_W-1:0] xbar_req_addr;
  input wire [CL2_TXN_W-1:0] xbar_req_txn;
  input wire xbar_amo_unsupp;
  input wire xbar_amo_misalign;

  // ARBITER PICK
  input wire arb_pick_valid;
  input wire arb_pick_replay;
  input wire arb_pick_send;
  input wire arb_pick_install;
  input wire arb_pick_srsp;
  input wire [CL2_MSHR_W-1:0] arb_pick_mshr;
  input wire [CL2_CORE_W-1:0] arb_pick_slot;
  input wire arb_pick_fix;
  input wire [CL2_LA_W-1:0] fix_pick_line;
  input wire [CL2_CORE_W-1:0] fix_pick_core;
  input wire arb_pick_mnt;
  input wire [CL2_MOP_W-1:0] mnt_op;
  input wire [CL2_LA_W-1:0] mnt_line;
  input wire [CL2_SET_W-1:0] mnt_set;
  input wire [CL2_WAY_W-1:0] mnt_way;
  input wire [CL2_MSHR_W-1:0] mshr_free_idx;
  input wire [CL2_TRACKER_W-1:0] trk_free_idx;

  // MSHR AND WRITEBACK SLOT READ
  input wire [CL2_LA_W-1:0] mshr_rd_line;
  input wire mshr_rd_crit;
  input wire [CL2_REQ_OP_W-1:0] mshr_rd_opcode;
  input wire [CL2_SRC_W-1:0] mshr_rd_src;
  input wire [CL2_TXN_W-1:0] mshr_rd_txn;
  input wire [CL2_TRACKER_W-1:0] mshr_rd_tracker;
  input wire [CL2_WAY_W-1:0] mshr_rd_way;
  input wire mshr_rd_lbsel;
  input wire mshr_rd_fill_err;
  input wire mshr_rd_fill_dec;
  input wire [CL2_DIR_W-1:0] mshr_rd_dir;
  input wire mshr_rd_nowrite;
  input wire mshr_rd_rmw;
  input wire mshr_rd_mnt;
  input wire [CL2_MOP_W-1:0] mshr_rd_mop;
  input wire [CL2_WAY_W-1:0] mshr_rd_mway;
  input wire mshr_rd_linked;
  input wire mshr_rd_vsrc;
  input wire [CL2_VICTIM_W-1:0] mshr_rd_victim;
  input wire mshr_rd_lbhit;
  input wire [CL2_SRSP_OP_W-1:0] wb_rd_opcode;
  input wire [CL2_LA_W-1:0] wb_rd_line;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CL2_STAG_W-1:0] wb_rd_stag;  // bank field already routed by the crossbar
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CL2_TXN_W-1:0] wb_rd_txn;

  // P0
  output wire pick_drop;
  output wire alloc_p0;
  output wire alloc_trk_p0;
  output wire v_p0;
  output wire fix_p0;
  output wire [CL2_LA_W-1:0] line_p0;
  output wire crit_p0;
  output wire [CL2_REQ_OP_W-1:0] opcode_p0;
  output wire [CL2_SRC_W-1:0] src_p0;
  output wire [CL2_TXN_W-1:0] txn_p0;

  // P1
  output reg v_p1;
  output reg fix_p1;
  output reg inst_p1;
  output reg lbsel_p1;
  output reg [CL2_MSHR_W-1:0] mshr_p1;
  output reg [CL2_LA_W-1:0] line_p1;

  // P2
  output reg v_p2;
  output reg mnt_p2;  // maintenance operation to decide
  output reg req_p2;
  output reg fix_p2;  // directory repair
  output reg new_p2;
  output reg send_p2;
  output reg inst_p2;
  output reg srsp_p2;
  output reg mayw_p2;
  output reg lbhit_p2;
  output reg [CL2_MSHR_W-1:0] mshr_p2;
  output reg [CL2_LA_W-1:0] line_p2;
  output reg crit_p2;
  output reg [CL2_REQ_OP_W-1:0] opcode_p2;
  output reg [CL2_SRC_W-1:0] src_p2;
  output reg [CL2_TXN_W-1:0] txn_p2;
  output reg [CL2_TRACKER_W-1:0] trk_p2;
  output reg [CL2_WAY_W-1:0] way_p2;
  output reg lbsel_p2;
  output reg ferr_p2;
  output reg fdec_p2;
  output reg [CL2_DIR_W-1:0] dfin_p2;
  output reg vsrc_p2;
  output reg [CL2_VICTIM_W-1:0] vidx_p2;
  output reg [CL2_SRSP_OP_W-1:0] sop_p2;
  output reg [CL2_STAG_IDX_W-1:0] stag_p2;  // bank field dropped
  output reg aun_p2;  // AMO operation unsupported
  output reg amis_p2;  // AMO address misaligned
  output reg nwr_p2;  // merge result without a data write
  output reg rmwi_p2;  // install of a merge result
  output reg mntq_p2;  // any operation of a maintenance MSHR
  output reg [CL2_MOP_W-1:0] mop_p2;
  output reg [CL2_WAY_W-1:0] mway_p2;
  output wire io_write_p2;
  output wire [CL2_SRC_W-1:0] part_p2;

  // OPERATION SELECT
  // A maintenance operation is never taken in a request slot, so it is a pick
  // that allocates an MSHR like a new request.
  localparam [CL2_SRC_W-1:0] SRC_MNT = CL2_NSRC[CL2_SRC_W-1:0];
  localparam [CL2_TAG_W-1:0] NO_TAG = {CL2_TAG_W{1'b0}};
  wire is_new_p0 = xbar_req_valid;
  wire is_pick_p0 = arb_pick_valid && !xbar_req_valid;
  wire take_p0 = is_pick_p0 && arb_pick_mnt;

  assign fix_p0 = is_pick_p0 && arb_pick_fix;
  assign pick_drop = arb_pick_valid && xbar_req_valid;
  assign v_p0 = is_new_p0 || is_pick_p0;

  // A snooping hit whose line waits in its line buffer is picked as a send
  // and runs as a replay that answers from the line buffer.
  wire lbhit_p0 = is_pick_p0 && arb_pick_send && mshr_rd_lbhit;
  wire mntq_p0 = take_p0 || (is_pick_p0 && !arb_pick_fix && mshr_rd_mnt);
  wire mnt_p0 = take_p0 || (is_pick_p0 && arb_pick_replay && mshr_rd_mnt);
  wire req_p0 = is_new_p0 || (is_pick_p0 && arb_pick_replay && !mshr_rd_mnt) || lbhit_p0;
  wire send_p0 = is_pick_p0 && arb_pick_send && !mshr_rd_lbhit;
  wire inst_p0 = is_pick_p0 && arb_pick_install;
  wire srsp_p0 = is_pick_p0 && arb_pick_srsp;
  wire [CL2_MSHR_W-1:0] mshr_p0 = (is_new_p0 || take_p0) ? mshr_free_idx : arb_pick_mshr;
  wire way_op_p0 = (mnt_op == CL2_MOP_CLEAN_WAY) || (mnt_op == CL2_MOP_CLEAN_INV_WAY) ||
      (mnt_op == CL2_MOP_SCRUB_WAY);
  wire [CL2_LA_W-1:0] mnt_line_p0 = way_op_p0 ? cl2_line_of(
      cfg_bank_id, mnt_set, NO_TAG
  ) : mnt_line;
  wire [CL2_TRACKER_W-1:0] trk_p0;

  assign line_p0 = is_new_p0 ? xbar_req_addr[CL2_PA_W-1:CL2_OFFSET_W] : take_p0 ? mnt_line_p0 :
      fix_p0 ? fix_pick_line : srsp_p0 ? wb_rd_line : mshr_rd_line;
  assign crit_p0 = is_new_p0 ? xbar_req_addr[CL2_OFFSET_W-1] : mshr_rd_crit;
  assign opcode_p0 = is_new_p0 ? xbar_req_opcode : take_p0 ? CL2_REQ_READ_SHARED : mshr_rd_opcode;
  assign src_p0 = is_new_p0 ? xbar_req_src : take_p0 ? SRC_MNT : fix_p0 ? {1'b0, fix_pick_core} :
      srsp_p0 ? {1'b0, arb_pick_slot} : mshr_rd_src;

  wire [CL2_MOP_W-1:0] mop_p0 = take_p0 ? mnt_op : mshr_rd_mop;
  assign txn_p0 = is_new_p0 ? xbar_req_txn : srsp_p0 ? wb_rd_txn : mshr_rd_txn;
  assign trk_p0 = is_new_p0 ? trk_free_idx : mshr_rd_tracker;

  wire srsp_data_p0 = (wb_rd_opcode == CL2_SRSP_WRITEBACK) ||
      (wb_rd_opcode == CL2_SRSP_INV_DATA) || (wb_rd_opcode == CL2_SRSP_SHARED_DATA);
  wire may_write_p0 = (inst_p0 && !mshr_rd_fill_err) || (srsp_p0 && srsp_data_p0);

  assign alloc_p0 = is_new_p0 || take_p0;
  assign alloc_trk_p0 = is_new_p0 && (xbar_req_src < CL2_SRC_IO);

  // P1 AND P2 REGISTERS
  reg req_p1;
  reg new_p1;
  reg send_p1;
  reg srsp_p1;
  reg mayw_p1;
  reg lbhit_p1;
  reg mnt_p1;
  reg crit_p1;
  reg [CL2_REQ_OP_W-1:0] opcode_p1;
  reg [CL2_SRC_W-1:0] src_p1;
  reg [CL2_TXN_W-1:0] txn_p1;
  reg [CL2_TRACKER_W-1:0] trk_p1;
  reg [CL2_WAY_W-1:0] way_p1;
  reg ferr_p1;
  reg fdec_p1;
  reg [CL2_DIR_W-1:0] dfin_p1;
  reg vsrc_p1;
  reg [CL2_VICTIM_W-1:0] vidx_p1;
  reg [CL2_SRSP_OP_W-1:0] sop_p1;
  reg [CL2_STAG_IDX_W-1:0] stag_p1;
  reg aun_p1;
  reg amis_p1;
  reg nwr_p1;
  reg rmwi_p1;
  reg mntq_p1;
  reg [CL2_MOP_W-1:0] mop_p1;
  reg [CL2_WAY_W-1:0] mway_p1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_p1   <= 1'b0;
      v_p2   <= 1'b0;
      mnt_p1 <= 1'b0;
      mnt_p2 <= 1'b0;
    end else begin
      v_p1   <= v_p0;
      v_p2   <= v_p1;
      mnt_p1 <= v_p0 && mnt_p0;
      mnt_p2 <= mnt_p1;
    end
  end

  always @(posedge clk) begin
    req_p1    <= req_p0;
    fix_p1    <= fix_p0;
    new_p1    <= is_new_p0 || take_p0 || (mnt_p0 && !mshr_rd_linked);
    send_p1   <= send_p0;
    inst_p1   <= inst_p0;
    srsp_p1   <= srsp_p0;
    mayw_p1   <= v_p0 && may_write_p0;
    lbhit_p1  <= lbhit_p0;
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
    fdec_p1   <= mshr_rd_fill_dec;
    dfin_p1   <= mshr_rd_dir;
    vsrc_p1   <= mshr_rd_vsrc;
    vidx_p1   <= mshr_rd_victim;
    sop_p1    <= wb_rd_opcode;
    stag_p1   <= wb_rd_stag[CL2_STAG_IDX_W-1:0];
    aun_p1    <= is_new_p0 && xbar_amo_unsupp;
    amis_p1   <= is_new_p0 && xbar_amo_misalign;
    nwr_p1    <= mshr_rd_nowrite;
    rmwi_p1   <= mshr_rd_rmw;
    mntq_p1   <= mntq_p0;
    mop_p1    <= mop_p0;
    mway_p1   <= take_p0 ? mnt_way : mshr_rd_mway;

    req_p2    <= req_p1;
    fix_p2    <= fix_p1;
    new_p2    <= new_p1;
    send_p2   <= send_p1;
    inst_p2   <= inst_p1;
    srsp_p2   <= srsp_p1;
    mayw_p2   <= mayw_p1;
    lbhit_p2  <= lbhit_p1;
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
    fdec_p2   <= fdec_p1;
    dfin_p2   <= dfin_p1;
    vsrc_p2   <= vsrc_p1;
    vidx_p2   <= vidx_p1;
    sop_p2    <= sop_p1;
    stag_p2   <= stag_p1;
    aun_p2    <= aun_p1;
    amis_p2   <= amis_p1;
    nwr_p2    <= nwr_p1;
    rmwi_p2   <= rmwi_p1;
    mntq_p2   <= mntq_p1;
    mop_p2    <= mop_p1;
    mway_p2   <= mway_p1;
  end

  // P2 SOURCE DECODE
  // A prefetch allocates under the partition mask of the core in its
  // transaction ID, and the I/O port under mask 8.
  assign io_write_p2 = (src_p2 == CL2_SRC_IO) && (opcode_p2 != CL2_REQ_READ_SHARED);
  assign part_p2 = (src_p2 == CL2_SRC_PF) ? {1'b0, txn_p2[CL2_CORE_W-1:0]} : src_p2;

endmodule
