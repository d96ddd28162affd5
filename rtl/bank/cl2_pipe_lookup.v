// P3 and P4 stage registers of the bank pipeline, with the AXI read launch at P3.
module cl2_pipe_lookup #(
    parameter integer BANKS       = 4,
    parameter integer SETS        = 512,
    parameter integer HAS_ATOMICS = 1
) (
    clk,
    rst_n,
    cfg_bank_id,
    init_done,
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
    trow_ins_p3,
    hit_p3,
    line_match_any_p3,
    vic_match_any_p3,
    hold_set_p3,
    mshr_ar_done,
    mshr_ar_free,
    ctl_mask_write,
    v_p3,
    mnt_p3,
    req_p3,
    send_p3,
    inst_p3,
    srsp_p3,
    mayw_p3,
    lbhit_p3,
    mshr_p3,
    line_p3,
    crit_p3,
    core_p3,
    way_p3,
    lbsel_p3,
    ferr_p3,
    vidx_p3,
    sop_p3,
    stag_p3,
    nwr_p3,
    set_eq_p3,
    way_op_p3,
    first_way_p3,
    cmp_line_p3,
    amo_refused_p3,
    ar_p3,
    v_p4,
    mnt_p4,
    req_p4,
    fix_p4,
    new_p4,
    send_p4,
    inst_p4,
    srsp_p4,
    lbhit_p4,
    mshr_p4,
    line_p4,
    crit_p4,
    opcode_p4,
    src_p4,
    txn_p4,
    trk_p4,
    way_p4,
    lbsel_p4,
    ferr_p4,
    fdec_p4,
    dfin_p4,
    vsrc_p4,
    vidx_p4,
    sop_p4,
    stag_p4,
    aun_p4,
    amis_p4,
    nwr_p4,
    rmwi_p4,
    mntq_p4,
    mop_p4,
    in_p4,
    io_p4,
    pf_p4,
    core_src_p4,
    part_p4,
    ar_p4,
    mask_write_p4
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  /* verilator lint_off UNUSEDSIGNAL */  // the bank hash ignores bank bits above the bank count
  `include "cl2_defs.vh"
  `include "cl2_geom.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TAGE_W = CL2_TAG_W + 1;
  localparam integer TROW_W = CL2_WAYS * TAGE_W;

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire [CL2_BANK_ID_W-1:0] cfg_bank_id;
  input wire init_done;

  // P2
  input wire v_p2;
  input wire mnt_p2;
  input wire req_p2;
  input wire fix_p2;
  input wire new_p2;
  input wire send_p2;
  input wire inst_p2;
  input wire srsp_p2;
  input wire mayw_p2;
  input wire lbhit_p2;
  input wire [CL2_MSHR_W-1:0] mshr_p2;
  input wire [CL2_LA_W-1:0] line_p2;
  input wire crit_p2;
  input wire [CL2_REQ_OP_W-1:0] opcode_p2;
  input wire [CL2_SRC_W-1:0] src_p2;
  input wire [CL2_TXN_W-1:0] txn_p2;
  input wire [CL2_TRACKER_W-1:0] trk_p2;
  input wire [CL2_WAY_W-1:0] way_p2;
  input wire lbsel_p2;
  input wire ferr_p2;
  input wire fdec_p2;
  input wire [CL2_DIR_W-1:0] dfin_p2;
  input wire vsrc_p2;
  input wire [CL2_VICTIM_W-1:0] vidx_p2;
  input wire [CL2_SRSP_OP_W-1:0] sop_p2;
  input wire [CL2_STAG_IDX_W-1:0] stag_p2;
  input wire aun_p2;
  input wire amis_p2;
  input wire nwr_p2;
  input wire rmwi_p2;
  input wire mntq_p2;
  input wire [CL2_MOP_W-1:0] mop_p2;
  input wire [CL2_WAY_W-1:0] mway_p2;

  // P3 LOOKUP RESULTS
  input wire [TROW_W-1:0] trow_ins_p3;
  input wire hit_p3;
  input wire line_match_any_p3;
  input wire vic_match_any_p3;
  input wire hold_set_p3;  // a line of the set waits for a directory repair
  input wire [CL2_MSHRS-1:0] mshr_ar_done;
  input wire mshr_ar_free;
  input wire ctl_mask_write;

  // P3
  output reg v_p3;
  output reg mnt_p3;
  output reg req_p3;
  output reg send_p3;
  output reg inst_p3;
  output reg srsp_p3;
  output reg mayw_p3;
  output reg lbhit_p3;
  output reg [CL2_MSHR_W-1:0] mshr_p3;
  output reg [CL2_LA_W-1:0] line_p3;
  output reg crit_p3;
  output wire [CL2_CORE_W-1:0] core_p3;
  output reg [CL2_WAY_W-1:0] way_p3;
  output reg lbsel_p3;
  output reg ferr_p3;
  output reg [CL2_VICTIM_W-1:0] vidx_p3;
  output reg [CL2_SRSP_OP_W-1:0] sop_p3;
  output reg [CL2_STAG_IDX_W-1:0] stag_p3;
  output reg nwr_p3;
  output reg set_eq_p3;  // the operations at P3 and P4 share a set
  output wire way_op_p3;
  output wire first_way_p3;  // first pass of a by-way operation
  output wire [CL2_LA_W-1:0] cmp_line_p3;  // line_p3, or the line held in a by-way operation's way
  output wire amo_refused_p3;
  output wire ar_p3;

  // P4
  output reg v_p4;
  output reg mnt_p4;
  output reg req_p4;
  output reg fix_p4;
  output reg new_p4;
  output reg send_p4;
  output reg inst_p4;
  output reg srsp_p4;
  output reg lbhit_p4;
  output reg [CL2_MSHR_W-1:0] mshr_p4;
  output reg [CL2_LA_W-1:0] line_p4;
  output reg crit_p4;
  output reg [CL2_REQ_OP_W-1:0] opcode_p4;
  output reg [CL2_SRC_W-1:0] src_p4;
  output reg [CL2_TXN_W-1:0] txn_p4;
  output reg [CL2_TRACKER_W-1:0] trk_p4;
  output reg [CL2_WAY_W-1:0] way_p4;
  output reg lbsel_p4;
  output reg ferr_p4;
  output reg fdec_p4;
  output reg [CL2_DIR_W-1:0] dfin_p4;
  output reg vsrc_p4;
  output reg [CL2_VICTIM_W-1:0] vidx_p4;
  output reg [CL2_SRSP_OP_W-1:0] sop_p4;
  output reg [CL2_STAG_IDX_W-1:0] stag_p4;
  output reg aun_p4;
  output reg amis_p4;
  output reg nwr_p4;
  output reg rmwi_p4;
  output reg mntq_p4;
  output reg [CL2_MOP_W-1:0] mop_p4;
  output wire in_p4;
  output wire io_p4;
  output wire pf_p4;
  output wire core_src_p4;
  output wire [CL2_SRC_W-1:0] part_p4;
  output reg ar_p4;
  output reg mask_write_p4;

  // P3 AND P4 REGISTERS
  reg fix_p3;
  reg new_p3;
  reg [CL2_REQ_OP_W-1:0] opcode_p3;
  reg [CL2_SRC_W-1:0] src_p3;
  reg [CL2_TXN_W-1:0] txn_p3;
  reg [CL2_TRACKER_W-1:0] trk_p3;
  reg fdec_p3;
  reg [CL2_DIR_W-1:0] dfin_p3;
  reg vsrc_p3;
  reg aun_p3;
  reg amis_p3;
  reg rmwi_p3;
  reg mntq_p3;
  reg [CL2_MOP_W-1:0] mop_p3;
  reg [CL2_WAY_W-1:0] mway_p3;

  wire [CL2_SET_W-1:0] set_p2 = cl2_set_of(line_p2);
  wire [CL2_SET_W-1:0] set_p3 = cl2_set_of(line_p3);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_p3   <= 1'b0;
      v_p4   <= 1'b0;
      mnt_p3 <= 1'b0;
      mnt_p4 <= 1'b0;
    end else begin
      v_p3   <= v_p2;
      v_p4   <= v_p3;
      mnt_p3 <= mnt_p2;
      mnt_p4 <= mnt_p3;
    end
  end

  // The set compare of the operations at P3 and P4 is made a cycle early, so
  // the row forwarding at P3 starts from a flop.
  always @(posedge clk) begin
    set_eq_p3 <= (set_p2 == set_p3);
  end

  always @(posedge clk) begin
    req_p3    <= req_p2;
    fix_p3    <= fix_p2;
    new_p3    <= new_p2;
    send_p3   <= send_p2;
    inst_p3   <= inst_p2;
    srsp_p3   <= srsp_p2;
    mayw_p3   <= mayw_p2;
    lbhit_p3  <= lbhit_p2;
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
    fdec_p3   <= fdec_p2;
    dfin_p3   <= dfin_p2;
    vsrc_p3   <= vsrc_p2;
    vidx_p3   <= vidx_p2;
    sop_p3    <= sop_p2;
    stag_p3   <= stag_p2;
    aun_p3    <= aun_p2;
    amis_p3   <= amis_p2;
    nwr_p3    <= nwr_p2;
    rmwi_p3   <= rmwi_p2;
    mntq_p3   <= mntq_p2;
    mop_p3    <= mop_p2;
    mway_p3   <= mway_p2;

    req_p4    <= req_p3;
    fix_p4    <= fix_p3;
    new_p4    <= new_p3;
    send_p4   <= send_p3;
    inst_p4   <= inst_p3;
    srsp_p4   <= srsp_p3;
    lbhit_p4  <= lbhit_p3;
    mshr_p4   <= mshr_p3;
    line_p4   <= cmp_line_p3;
    crit_p4   <= crit_p3;
    opcode_p4 <= opcode_p3;
    src_p4    <= src_p3;
    txn_p4    <= txn_p3;
    trk_p4    <= trk_p3;
    way_p4    <= way_p3;
    lbsel_p4  <= lbsel_p3;
    ferr_p4   <= ferr_p3;
    fdec_p4   <= fdec_p3;
    dfin_p4   <= dfin_p3;
    vsrc_p4   <= vsrc_p3;
    vidx_p4   <= vidx_p3;
    sop_p4    <= sop_p3;
    stag_p4   <= stag_p3;
    aun_p4    <= aun_p3;
    amis_p4   <= amis_p3;
    mntq_p4   <= mntq_p3;
    nwr_p4    <= nwr_p3;
    rmwi_p4   <= rmwi_p3;
    mop_p4    <= mop_p3;
  end

  assign core_p3 = src_p3[CL2_CORE_W-1:0];

  // LINE OF A BY-WAY MAINTENANCE OPERATION
  // On its first pass the operation takes the line held in its way, and
  // every match from P3 on uses that line.
  assign way_op_p3 = (mop_p3 == CL2_MOP_CLEAN_WAY) || (mop_p3 == CL2_MOP_CLEAN_INV_WAY) ||
      (mop_p3 == CL2_MOP_SCRUB_WAY);
  assign first_way_p3 = mnt_p3 && new_p3 && way_op_p3;

  // No maintenance operation sits at P4 behind one at P3, because read
  // operations enter P0 at least two cycles apart. The way's tag therefore
  // needs only the install forward, which keeps the late P4 maintenance
  // outcome off the line compare.
  wire [CL2_TAG_W-1:0] mway_tag_p3 = trow_ins_p3[mway_p3*TAGE_W+:CL2_TAG_W];
  wire [ CL2_LA_W-1:0] line_way_p3 = cl2_line_of(cfg_bank_id, set_p3, mway_tag_p3);
  assign cmp_line_p3 = first_way_p3 ? line_way_p3 : line_p3;

  // AXI READ LAUNCH
  // Launched only when nothing else can own the line. Otherwise P4 defers
  // the read to the MSHR file, which sends it when the register frees.
  wire io_write_p3 = (src_p3 == CL2_SRC_IO) && (opcode_p3 != CL2_REQ_READ_SHARED);
  wire p4_may_alloc = v_p4 && req_p4 && set_eq_p3;
  wire amo_p3 = opcode_p3 == CL2_REQ_AMO;
  wire ar_ok_p3 = v_p3 && req_p3 && !amo_refused_p3 && !io_write_p3 && !hit_p3 &&
      !mshr_ar_done[mshr_p3] && !(new_p3 && line_match_any_p3) && !vic_match_any_p3 &&
      !p4_may_alloc && !hold_set_p3 && init_done;

  assign amo_refused_p3 = amo_p3 && ((HAS_ATOMICS == 0) || aun_p3 || amis_p3);
  assign ar_p3 = ar_ok_p3 && mshr_ar_free;

  // A mask write seen while the request was at P2 or P3 wakes it as well,
  // because its victim choice used the mask sampled at P2.
  reg mask_write_p3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_p4         <= 1'b0;
      mask_write_p3 <= 1'b0;
      mask_write_p4 <= 1'b0;
    end else begin
      ar_p4         <= ar_p3;
      mask_write_p3 <= ctl_mask_write;
      mask_write_p4 <= ctl_mask_write || mask_write_p3;
    end
  end

  // P4 SOURCE DECODE
  assign in_p4 = v_p4 && inst_p4;
  assign io_p4 = (src_p4 == CL2_SRC_IO);
  assign pf_p4 = (src_p4 == CL2_SRC_PF);
  assign core_src_p4 = (src_p4 < CL2_SRC_IO);
  assign part_p4 = pf_p4 ? {1'b0, txn_p4[CL2_CORE_W-1:0]} : src_p4;

endmodule
