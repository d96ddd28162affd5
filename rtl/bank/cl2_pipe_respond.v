// P4 outcomes sent to the response unit, merge path and event counters.
module cl2_pipe_respond (
    cfg_bank_id,
    early_go_p2,
    lb_early_p2,
    v_p4,
    req_p4,
    send_p4,
    new_p4,
    in_p4,
    srsp_p4,
    mnt_p4,
    lbhit_p4,
    line_p4,
    src_p4,
    opcode_p4,
    trk_p4,
    ferr_p4,
    fdec_p4,
    owner_v_p4,
    nwr_p4,
    rmwi_p4,
    mop_p4,
    early_p4,
    lb_uncorr_hit_p4,
    vvalid_p4,
    dec_data,
    dec_early_use,
    dec_snoop,
    dec_upgrade,
    dec_amo,
    dec_amo_status,
    dec_shared,
    dec_rmw,
    dec_rmw_miss,
    dec_alloc,
    mnt_done,
    mnt_scrub,
    first_way_p4,
    mnt_abort_p4,
    srp_wback_p4,
    srp_retry_p4,
    srp_retry_release_p4,
    srp_wback_hold_p4,
    srp_proto_err_p4,
    early_resv_p2,
    cap_p4,
    early_use_p4,
    pipe_p4_rspd,
    pipe_p4_rspd_watch,
    pipe_p4_rspd_lb,
    pipe_p4_rspd_err,
    pipe_p4_rspd_dec,
    pipe_p4_rspd_ecc,
    pipe_p4_rsp_opcode,
    pipe_p4_rsp_ctag,
    pipe_p4_rspc,
    pipe_p4_rspc_status,
    pipe_p4_return_wback,
    pipe_waypred_miss,
    pipe_proto_err,
    pipe_proto_err_line,
    pipe_p4_lookup,
    pipe_p4_rmw,
    pipe_p4_rmw_kind,
    pipe_p4_rmw_nodata,
    pipe_p4_amo_resv,
    pipe_p4_relink,
    pipe_p4_nolink,
    pipe_p4_mnt_done,
    pipe_pf_issue
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // EARLY READ AT P2
  input wire early_go_p2;
  input wire lb_early_p2;

  // OPERATION AT P4
  input wire [CL2_BANK_ID_W-1:0] cfg_bank_id;
  input wire v_p4;
  input wire req_p4;
  input wire send_p4;
  input wire new_p4;
  input wire in_p4;  // install
  input wire srsp_p4;
  input wire mnt_p4;
  input wire lbhit_p4;
  input wire [CL2_LA_W-1:0] line_p4;
  input wire [CL2_SRC_W-1:0] src_p4;
  input wire [CL2_REQ_OP_W-1:0] opcode_p4;
  input wire [CL2_TRACKER_W-1:0] trk_p4;
  input wire ferr_p4;
  input wire fdec_p4;
  input wire owner_v_p4;  // the install leaves the line with an owner
  input wire nwr_p4;
  input wire rmwi_p4;
  input wire [CL2_MOP_W-1:0] mop_p4;
  input wire early_p4;
  input wire lb_uncorr_hit_p4;
  input wire vvalid_p4;

  // DECISIONS
  input wire dec_data;
  input wire dec_early_use;
  input wire dec_snoop;
  input wire dec_upgrade;
  input wire dec_amo;
  input wire [CL2_STATUS_W-1:0] dec_amo_status;
  input wire dec_shared;
  input wire dec_rmw;
  input wire dec_rmw_miss;
  input wire dec_alloc;
  input wire mnt_done;
  input wire mnt_scrub;
  input wire first_way_p4;
  input wire mnt_abort_p4;
  input wire srp_wback_p4;
  input wire srp_retry_p4;
  input wire srp_retry_release_p4;
  input wire srp_wback_hold_p4;
  input wire srp_proto_err_p4;

  // DATA PORT RESERVATION AND LINE BUFFER CAPTURE
  output wire early_resv_p2;
  output wire cap_p4;
  output wire early_use_p4;

  // TO THE RESPONSE UNIT
  output wire pipe_p4_rspd;
  output wire pipe_p4_rspd_watch;
  output wire pipe_p4_rspd_lb;
  output wire pipe_p4_rspd_err;
  output wire pipe_p4_rspd_dec;
  output wire pipe_p4_rspd_ecc;
  output wire [CL2_RSP_OP_W-1:0] pipe_p4_rsp_opcode;
  output wire [CL2_CTAG_W-1:0] pipe_p4_rsp_ctag;
  output wire pipe_p4_rspc;
  output wire [CL2_STATUS_W-1:0] pipe_p4_rspc_status;
  output wire pipe_p4_return_wback;

  // EVENTS
  output wire pipe_waypred_miss;
  output wire pipe_proto_err;
  output wire [CL2_LA_W-1:0] pipe_proto_err_line;
  output wire pipe_p4_lookup;
  output wire pipe_pf_issue;

  // MERGE PATH AND MAINTENANCE
  output wire pipe_p4_rmw;
  output wire [CL2_RMW_KIND_W-1:0] pipe_p4_rmw_kind;
  output wire pipe_p4_rmw_nodata;
  output wire pipe_p4_amo_resv;
  output wire pipe_p4_relink;
  output wire pipe_p4_nolink;
  output wire pipe_p4_mnt_done;

  // EVENTS
  assign pipe_waypred_miss   = early_p4 && !early_use_p4;
  assign pipe_proto_err      = srp_proto_err_p4 && !srp_retry_p4;
  assign pipe_proto_err_line = line_p4;

  // SOURCE AND OPCODE
  wire io_p4 = (src_p4 == CL2_SRC_IO);
  wire pf_p4 = (src_p4 == CL2_SRC_PF);
  wire core_src_p4 = (src_p4 < CL2_SRC_IO);
  wire amo_p4 = opcode_p4 == CL2_REQ_AMO;
  wire io_write_p4 = io_p4 && (opcode_p4 != CL2_REQ_READ_SHARED);
  wire sd_p4 = v_p4 && send_p4;

  // EARLY DATA PORT USE
  assign early_resv_p2 = early_go_p2 || lb_early_p2;
  assign early_use_p4 = dec_early_use || (dec_data && lbhit_p4 && early_p4);

  // SNOOPING HIT CAPTURE
  // An AMO or I/O write reads its line again after the snoops, into the
  // merge path, so its snooping pass captures nothing.
  assign cap_p4 = dec_snoop && !lbhit_p4 && !amo_p4 && !io_write_p4;

  // RESPONSE UNIT
  // An AMO or I/O merge whose fill failed is answered from its send on the
  // control port. An I/O write or merge is answered at the install of its
  // merge result, once the line is in the array.
  wire amo_send_p4 = sd_p4 && amo_p4;
  wire io_send_p4 = sd_p4 && io_write_p4;
  wire io_done_p4 = in_p4 && rmwi_p4 && io_write_p4;

  assign pipe_p4_rspd = dec_data || (sd_p4 && !pf_p4 && !amo_p4 && !io_write_p4);
  assign pipe_p4_rspd_watch = dec_data && !lbhit_p4 && core_src_p4;
  assign pipe_p4_rspd_lb = sd_p4 || lbhit_p4;
  assign pipe_p4_rspd_err = sd_p4 && ferr_p4;
  assign pipe_p4_rspd_dec = io_p4 && fdec_p4;
  assign pipe_p4_rspd_ecc = lbhit_p4 && lb_uncorr_hit_p4;
  assign pipe_p4_rsp_opcode = io_write_p4 ? CL2_RSP_IO_DONE : io_p4 ? CL2_RSP_IO_DATA :
      dec_upgrade ? CL2_RSP_UPGRADE_ACK :
      (dec_amo || amo_send_p4) ? CL2_RSP_AMO_RESULT : srsp_p4 ? CL2_RSP_WB_ACK :
      ((dec_data && dec_shared) || (sd_p4 && !owner_v_p4)) ?
      CL2_RSP_DATA_SHARED : CL2_RSP_DATA_UNIQUE;
  assign pipe_p4_rsp_ctag = (amo_p4 || srsp_p4 || !core_src_p4) ? {CL2_CTAG_W{1'b0}} :
      {cfg_bank_id, trk_p4};
  assign pipe_p4_rspc = dec_upgrade || dec_amo || amo_send_p4 || io_send_p4 || io_done_p4 ||
      srp_wback_p4;
  assign pipe_p4_rspc_status = dec_amo ? dec_amo_status :
      (io_send_p4 && fdec_p4) ? CL2_STATUS_DEC_ERR :
      (amo_send_p4 || io_send_p4) ? CL2_STATUS_BUS_ERR : (io_done_p4 && nwr_p4) ?
      CL2_STATUS_ECC_ERR : CL2_STATUS_OKAY;
  assign pipe_p4_return_wback = srp_retry_release_p4 || srp_wback_hold_p4;

  // FIRST LOOKUP AND PREFETCH ISSUE
  assign pipe_p4_lookup = v_p4 && req_p4 && new_p4;
  assign pipe_pf_issue = dec_alloc && pf_p4;

  // MERGE PATH
  assign pipe_p4_rmw = dec_rmw || dec_rmw_miss || mnt_scrub;
  assign pipe_p4_rmw_kind = mnt_p4 ? CL2_RMW_SCRUB : io_p4 ? CL2_RMW_MERGE : CL2_RMW_AMO;
  assign pipe_p4_rmw_nodata = dec_rmw_miss && !vvalid_p4;
  assign pipe_p4_amo_resv = dec_rmw && amo_p4;

  // MAINTENANCE
  // A by-way operation that gave way takes its first pass again, unlinked.
  assign pipe_p4_relink = mnt_p4 && first_way_p4 && !mnt_abort_p4;
  assign pipe_p4_nolink = mnt_p4 && mnt_abort_p4;
  assign pipe_p4_mnt_done = mnt_done && (mop_p4 != CL2_MOP_SCRUB_WAY);

endmodule
