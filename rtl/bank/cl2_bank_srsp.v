// Snoop responses, WriteBacks and Evicts in the pipeline, with held WbAcks.
module cl2_bank_srsp (
    clk,
    rst_n,
    v_p3,
    srsp_p3,
    sop_p3,
    stag_p3,
    core_p2,
    hit_p3,
    hit_way_p3,
    hit_vec_p3,
    drow_cmp_p3,
    vic_match_any_p3,
    vfix_p3,
    lbb_busy_p3,
    snp_match_p3,
    snp_inval_p3,
    v_p4,
    srsp_p4,
    sop_p4,
    stag_p4,
    core_p4,
    line_p4,
    txn_p4,
    hit_p4,
    vic_hit_p4,
    merge_hit_p4,
    merge_mshr_p4,
    snooper_hit_p4,
    snooper_p4,
    mshr_inpipe,
    lbb_busy,
    snp_core_busy,
    snp_busy_line_flat,
    snp_last_p3,
    req_opcode_p3,
    mshr_sfwd_ok,
    req_core_p3,
    srp_write_p3,
    srp_sfwd_p3,
    srp_go_p4,
    srp_retry_p4,
    srp_retry_release_p4,
    srp_snp_p4,
    srp_vsnp_p4,
    srp_data_p4,
    srp_dir_we_p4,
    srp_dir_p4,
    srp_wb_vic_p4,
    srp_merge_p4,
    srp_lbb_we_p4,
    srp_lbb_idx_p4,
    srp_sfwd_p4,
    srp_sfwd_opcode_p4,
    srp_wback_p4,
    srp_wback_hold_p4,
    srp_wback_txn_p4,
    srp_wback_held,
    srp_proto_err_p4
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DROW_W = CL2_WAYS * CL2_DIR_W;
  localparam [CL2_STAG_IDX_W-1:0] VIC_BASE = CL2_MSHRS[CL2_STAG_IDX_W-1:0];

  // PORTS
  input wire clk;
  input wire rst_n;

  // MESSAGE AT P3
  input wire v_p3;
  input wire srsp_p3;
  input wire [CL2_SRSP_OP_W-1:0] sop_p3;
  input wire [CL2_STAG_IDX_W-1:0] stag_p3;
  input wire [CL2_CORE_W-1:0] core_p2;  // registered here for P3
  input wire hit_p3;
  input wire [CL2_WAY_W-1:0] hit_way_p3;
  input wire [CL2_WAYS-1:0] hit_vec_p3;  // at most one way hits
  input wire [DROW_W-1:0] drow_cmp_p3;
  input wire vic_match_any_p3;
  input wire vfix_p3;
  input wire lbb_busy_p3;  // an array read lands in line buffer B at P4 or later for this line
  input wire snp_match_p3;  // the tag names a snoop outstanding to this core
  input wire snp_inval_p3;  // that snoop is a SnpInvalidate

  // MESSAGE AT P4
  input wire v_p4;
  input wire srsp_p4;
  input wire [CL2_SRSP_OP_W-1:0] sop_p4;
  input wire [CL2_STAG_IDX_W-1:0] stag_p4;
  input wire [CL2_CORE_W-1:0] core_p4;
  input wire [CL2_LA_W-1:0] line_p4;
  input wire [CL2_TXN_W-1:0] txn_p4;
  input wire hit_p4;
  input wire vic_hit_p4;
  input wire merge_hit_p4;
  input wire [CL2_MSHR_W-1:0] merge_mshr_p4;
  input wire snooper_hit_p4;
  input wire [CL2_MSHR_W-1:0] snooper_p4;
  input wire [CL2_MSHRS-1:0] mshr_inpipe;
  input wire lbb_busy;  // the merge path writes line buffer B in the next cycle or soon after
  input wire [CL2_NCORE-1:0] snp_core_busy;
  input wire [CL2_NCORE*CL2_LA_W-1:0] snp_busy_line_flat;

  // SNOOP DATA FORWARDING
  input wire snp_last_p3;
  input wire [CL2_REQ_OP_W-1:0] req_opcode_p3;
  input wire mshr_sfwd_ok;
  input wire [CL2_CORE_W-1:0] req_core_p3;

  // DATA ARRAY WRITE AND FORWARD, DECIDED AT P3
  output wire srp_write_p3;
  output wire srp_sfwd_p3;  // reserves the forward path

  // OUTCOMES AT P4
  output wire srp_go_p4;  // the message leaves its slot
  output wire srp_retry_p4;
  output wire srp_retry_release_p4;  // a retried or dropped message gives back its WbAck slot
  output wire srp_snp_p4;
  output wire srp_vsnp_p4;
  output wire srp_data_p4;
  output wire srp_dir_we_p4;
  output wire [CL2_DIR_W-1:0] srp_dir_p4;
  output wire srp_wb_vic_p4;
  output wire srp_merge_p4;
  output wire srp_lbb_we_p4;
  output wire [CL2_MSHR_W-1:0] srp_lbb_idx_p4;
  output wire srp_sfwd_p4;
  output wire [CL2_RSP_OP_W-1:0] srp_sfwd_opcode_p4;
  output wire srp_wback_p4;  // WbAck on the control port now
  output wire srp_wback_hold_p4;
  output wire [CL2_TXN_W-1:0] srp_wback_txn_p4;
  output wire [CL2_NCORE-1:0] srp_wback_held;
  output wire srp_proto_err_p4;

  function carries_data;
    input [CL2_SRSP_OP_W-1:0] opcode;
    begin
      carries_data = (opcode == CL2_SRSP_WRITEBACK) || (opcode == CL2_SRSP_INV_DATA) ||
          (opcode == CL2_SRSP_SHARED_DATA);
    end
  endfunction

  // P3 CORE
  // The core number fans out to the owner compare of every way, so it is
  // registered here from P2 and the compare starts at a local flop.
  reg [CL2_CORE_W-1:0] core_p3;

  always @(posedge clk) begin
    core_p3 <= core_p2;
  end

  // P3 ARRAY WRITE
  // The data array command is registered at P3, so the write of a WriteBack
  // into its own line is decided here from the directory row with the P4
  // write of this cycle applied. A snoop response with data to an MSHR snoop
  // writes whenever its line hits.
  //
  // The owner is compared in every way before the way select. The write
  // takes the one-hot hit vector, so the hit reaches srp_write_p3 through one
  // AND-OR and no decode of the way number.
  wire [CL2_DIR_W-1:0] hdir_p3 = drow_cmp_p3[hit_way_p3*CL2_DIR_W+:CL2_DIR_W];
  reg [CL2_WAYS-1:0] owner_self_way_p3;
  integer w;

  always @(*) begin
    for (w = 0; w < CL2_WAYS; w = w + 1) begin
      owner_self_way_p3[w] = drow_cmp_p3[w*CL2_DIR_W+CL2_DIR_OWNER_V] &&
          (drow_cmp_p3[w*CL2_DIR_W+CL2_DIR_OWNER_LSB+:CL2_CORE_W] == core_p3);
    end
  end

  wire owner_self_p3 = owner_self_way_p3[hit_way_p3];
  wire owner_self_hit_p3 = |(owner_self_way_p3 & hit_vec_p3);
  wire wb_cand_p3 = v_p3 && srsp_p3 && (sop_p3 == CL2_SRSP_WRITEBACK) && hit_p3 &&
      !vic_match_any_p3 && !vfix_p3;
  wire wb_write_p3 = wb_cand_p3 && owner_self_hit_p3;
  wire msnp_write_p3 = v_p3 && srsp_p3 && (sop_p3 < CL2_SRSP_WRITEBACK) &&
      (stag_p3 < VIC_BASE) && snp_match_p3 && hit_p3 && carries_data(
      sop_p3
  );

  // A message with data may write line buffer B at P4. While an array read
  // for that buffer is due in the same cycle, or later for the same line, or
  // while the merge path owns the write port, the message is retried and
  // writes nothing.
  wire retry_p3 = v_p3 && srsp_p3 && carries_data(sop_p3) && (lbb_busy_p3 || lbb_busy);
  reg wb_write_p4;
  reg retry_q;
  reg match_p4;

  // The owner compare is taken last, one AND and one OR from the output.
  wire wb_go_p3 = wb_cand_p3 && !retry_p3;
  wire msnp_go_p3 = msnp_write_p3 && !retry_p3;

  assign srp_write_p3 = (wb_go_p3 && owner_self_hit_p3) || msnp_go_p3;

  // The last response to a snooping ReadShared or ReadUnique that brings the
  // owner's data answers the requester through the forward path. The path is
  // reserved here and is then always used at P4.
  wire req_rs_p3 = (req_opcode_p3 == CL2_REQ_READ_SHARED);
  wire req_ru_p3 = (req_opcode_p3 == CL2_REQ_READ_UNIQUE);
  reg  sfwd_q;
  reg  req_rs_q;

  assign srp_sfwd_p3 = msnp_go_p3 && snp_last_p3 && (req_rs_p3 || req_ru_p3) && mshr_sfwd_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_write_p4 <= 1'b0;
      retry_q     <= 1'b0;
      match_p4    <= 1'b0;
      sfwd_q      <= 1'b0;
    end else begin
      wb_write_p4 <= wb_write_p3 && !retry_p3;
      retry_q     <= retry_p3;
      match_p4    <= snp_match_p3;
      sfwd_q      <= srp_sfwd_p3;
    end
  end

  always @(posedge clk) begin
    req_rs_q <= req_rs_p3;
  end

  // HELD WBACK STATE
  reg [CL2_NCORE-1:0] wback_v_q;
  reg [CL2_TXN_W-1:0] wback_txn_q[0:CL2_NCORE-1];

  // P4 CLASSIFICATION
  // A snoop response whose tag names no snoop outstanding to its core is
  // dropped. It leaves its slot and changes nothing else.
  wire sr_any_p4 = v_p4 && srsp_p4;
  wire sr_p4 = sr_any_p4 && !retry_q;
  wire sr_resp_p4 = sr_p4 && (sop_p4 < CL2_SRSP_WRITEBACK);
  wire sr_snp_p4 = sr_resp_p4 && match_p4;
  wire sr_drop_p4 = sr_resp_p4 && !match_p4;
  wire sr_wbe_p4 = sr_p4 && !(sop_p4 < CL2_SRSP_WRITEBACK);
  wire sr_msnp_p4 = sr_snp_p4 && (stag_p4 < VIC_BASE);
  wire sr_wb_merge_p4 = sr_wbe_p4 && !vic_hit_p4 && merge_hit_p4;
  wire sr_wb_tag_p4 = sr_wbe_p4 && !vic_hit_p4 && !merge_hit_p4;
  wire merge_retry_p4 = sr_wb_merge_p4 && mshr_inpipe[merge_mshr_p4];

  // A retried snoop response took a WbAck slot only while its core had a
  // held WbAck, and that stays held until the response goes. A dropped one
  // took it in the same way and releases nothing.
  assign srp_retry_p4 = (sr_any_p4 && retry_q) || merge_retry_p4;
  assign srp_retry_release_p4 = (srp_retry_p4 &&
      (!(sop_p4 < CL2_SRSP_WRITEBACK) || wback_v_q[core_p4])) ||
      (sr_drop_p4 && wback_v_q[core_p4]);
  assign srp_go_p4 = sr_p4 && !merge_retry_p4;
  assign srp_snp_p4 = sr_snp_p4;
  assign srp_vsnp_p4 = sr_snp_p4 && (stag_p4 >= VIC_BASE);
  assign srp_data_p4 = carries_data(sop_p4);
  assign srp_wb_vic_p4 = sr_wbe_p4 && vic_hit_p4;
  assign srp_merge_p4 = sr_wb_merge_p4 && !merge_retry_p4;

  // DIRECTORY AFTER A HOLDER LEAVES OR DROPS TO SHARED
  // The new entry is decided at P3 from the row entry that the match unit
  // registers as hdir_p4, so srp_dir_p4 is one mux after flops. The pipeline
  // muxes it into the directory row write and its P3 forward, which left no
  // time for the decision at P4.
  //
  // Only a SnpRespS or SnpRespSData to a SnpShared keeps its core, and an S
  // answer to a SnpInvalidate counts as an I answer. The entry is used only
  // for a directory write at P4, which checks the message kind and retry, so
  // the keep term is taken from flops alone.
  wire [CL2_NCORE-1:0] self_bit_p3 = {{(CL2_NCORE - 1) {1'b0}}, 1'b1} << core_p3;
  wire [CL2_NCORE-1:0] sharers_p3 = hdir_p3[CL2_DIR_SHARER_LSB+:CL2_NCORE];
  wire owner_v_p3 = hdir_p3[CL2_DIR_OWNER_V];
  wire [CL2_CORE_W-1:0] owner_p3 = hdir_p3[CL2_DIR_OWNER_LSB+:CL2_CORE_W];
  wire [CL2_NCORE-1:0] owner_bit_p3 = owner_v_p3 ?
      ({{(CL2_NCORE - 1) {1'b0}}, 1'b1} << owner_p3) : {CL2_NCORE{1'b0}};
  wire self_holds_p3 = |((sharers_p3 | owner_bit_p3) & self_bit_p3);
  wire sr_to_s_p3 = (sop_p3 == CL2_SRSP_SHARED) || (sop_p3 == CL2_SRSP_SHARED_DATA);
  wire keep_p3 = sr_to_s_p3 && !snp_inval_p3;
  wire [CL2_DIR_W-1:0] leave_dir_p3;

  assign leave_dir_p3[CL2_DIR_SHARER_LSB+:CL2_NCORE] = (sharers_p3 & ~self_bit_p3) |
      ((keep_p3 && self_holds_p3) ? self_bit_p3 : {CL2_NCORE{1'b0}});
  assign leave_dir_p3[CL2_DIR_OWNER_V] = owner_v_p3 && !owner_self_p3;
  assign leave_dir_p3[CL2_DIR_OWNER_LSB+:CL2_CORE_W] = owner_p3;
  assign leave_dir_p3[CL2_DIR_DIRTY] = hdir_p3[CL2_DIR_DIRTY] || srp_write_p3;

  // DIRECTORY OF A FORWARDING RESPONSE
  // The requester's grant goes on top of the owner's change. A ReadShared
  // keeps the shared grant of its first P4, also when the owner kept no copy.
  wire [CL2_NCORE-1:0] req_bit_p3 = {{(CL2_NCORE - 1) {1'b0}}, 1'b1} << req_core_p3;
  wire fwd_shared_p3 = req_rs_p3;
  wire [CL2_DIR_W-1:0] fwd_dir_p3;

  assign fwd_dir_p3[CL2_DIR_SHARER_LSB+:CL2_NCORE] = fwd_shared_p3 ?
      (leave_dir_p3[CL2_DIR_SHARER_LSB+:CL2_NCORE] | req_bit_p3) : {CL2_NCORE{1'b0}};
  assign fwd_dir_p3[CL2_DIR_OWNER_V] = fwd_shared_p3 ? leave_dir_p3[CL2_DIR_OWNER_V] : 1'b1;
  assign fwd_dir_p3[CL2_DIR_OWNER_LSB+:CL2_CORE_W] = fwd_shared_p3 ? owner_p3 : req_core_p3;
  assign fwd_dir_p3[CL2_DIR_DIRTY] = leave_dir_p3[CL2_DIR_DIRTY];

  // DIRECTORY OUTCOME REGISTERS
  reg [CL2_DIR_W-1:0] leave_dir_p4;
  reg [CL2_DIR_W-1:0] fwd_dir_p4;
  reg self_holds_p4;
  reg self_owner_p4;

  always @(posedge clk) begin
    leave_dir_p4  <= leave_dir_p3;
    fwd_dir_p4    <= fwd_dir_p3;
    self_holds_p4 <= self_holds_p3;
    self_owner_p4 <= owner_self_p3;
  end

  // DIRECTORY WRITE AT P4
  wire sr_holder_p4 = hit_p4 && self_holds_p4;
  wire sr_msnp_write_p4 = sr_msnp_p4 && hit_p4 && srp_data_p4;

  // A clean leaves its line in the tags, sharers included, while its victim
  // entry writes the data. An Evict from such a sharer meets that entry and
  // must still take its core out of the tag directory. No WriteBack can meet
  // it, because the clean snooped the owner and hits wait for the entry.
  wire sr_evict_copy_p4 = srp_wb_vic_p4 && (sop_p4 == CL2_SRSP_EVICT) && sr_holder_p4;

  assign srp_dir_we_p4 = (sr_msnp_p4 && hit_p4) || (sr_wb_tag_p4 && sr_holder_p4) ||
      sr_evict_copy_p4;
  assign srp_sfwd_p4 = sfwd_q;
  assign srp_dir_p4 = srp_sfwd_p4 ? fwd_dir_p4 : leave_dir_p4;
  assign srp_sfwd_opcode_p4 = req_rs_q ? CL2_RSP_DATA_SHARED : CL2_RSP_DATA_UNIQUE;

  // LINE BUFFER B
  // Data for a line that a snooping hit holds in its line buffer goes there
  // as well as into the array, and WriteBack data merges into a miss.
  wire wb_snooper_p4 = wb_write_p4 && sr_wb_tag_p4 && snooper_hit_p4;

  assign srp_lbb_we_p4 = srp_go_p4 && ((sr_msnp_write_p4 && !srp_sfwd_p4) || wb_snooper_p4 ||
      (sr_wb_merge_p4 && (sop_p4 == CL2_SRSP_WRITEBACK)));
  assign srp_lbb_idx_p4 = sr_msnp_p4 ? stag_p4[CL2_MSHR_W-1:0] : wb_snooper_p4 ? snooper_p4 :
      merge_mshr_p4;

  // A WriteBack from a core that does not hold the line, or from a sharer,
  // is a protocol error.
  assign srp_proto_err_p4 = sr_wb_tag_p4 && (!sr_holder_p4 ||
      ((sop_p4 == CL2_SRSP_WRITEBACK) && !self_owner_p4));

  // HELD WBACK
  // A WriteBack or Evict that overtook a snoop already sent to its core gets
  // its WbAck only after that core's snoop response. A snoop that still waits
  // in the engine is sent later and may reach the core after the WbAck. The
  // writeback slot and the WbAck slot are freed at once, and the snoop
  // response reserves a WbAck slot again at its pick. A held WbAck must not
  // keep its slot, because the snoop response can queue behind a later
  // WriteBack of the same core that needs that slot.
  wire wback_release_p4 = sr_snp_p4 && wback_v_q[core_p4];

  assign srp_wback_hold_p4 = sr_wbe_p4 && !srp_retry_p4 && snp_core_busy[core_p4] &&
      (snp_busy_line_flat[core_p4*CL2_LA_W+:CL2_LA_W] == line_p4);
  assign srp_wback_p4 = (sr_wbe_p4 && !srp_retry_p4 && !srp_wback_hold_p4) || wback_release_p4;
  assign srp_wback_txn_p4 = wback_release_p4 ? wback_txn_q[core_p4] : txn_p4;
  assign srp_wback_held = wback_v_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wback_v_q <= {CL2_NCORE{1'b0}};
    end else begin
      if (wback_release_p4) begin
        wback_v_q[core_p4] <= 1'b0;
      end
      if (srp_wback_hold_p4) begin
        wback_v_q[core_p4] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (srp_wback_hold_p4) begin
      wback_txn_q[core_p4] <= txn_p4;
    end
  end

endmodule
