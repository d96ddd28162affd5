// Request opcode mapping, AMO checks and the qualifiers of arbiter and pipeline inputs.
module cl2_bank_request (
    xbar_req_opcode,
    xbar_req_offset,
    xbar_req_amo_op,
    xbar_req_amo_size,
    req_mrg,
    req_opcode,
    amo_unsupp,
    amo_misaligned,
    mshr_src_flat,
    pipe_p3_sfwd_idx,
    mshr_sfwd_ok,
    sfwd_core_ok,
    mshr_fwd_resv,
    mshr_sfwd_resv,
    fwd_resv_any,
    pipe_p4_merge,
    pipe_p4_merge_data,
    merge_lbb
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // REQUEST AT P0
  input wire [CL2_BOP_W-1:0] xbar_req_opcode;
  input wire [2:0] xbar_req_offset;  // byte within the 64-bit word
  input wire [CL2_AMO_OP_W-1:0] xbar_req_amo_op;
  input wire xbar_req_amo_size;
  output wire req_mrg;
  output reg [CL2_REQ_OP_W-1:0] req_opcode;
  output wire amo_unsupp;
  output wire amo_misaligned;

  // SNOOP FORWARD AT P3
  input wire [CL2_MSHRS*CL2_SRC_W-1:0] mshr_src_flat;
  input wire [CL2_MSHR_W-1:0] pipe_p3_sfwd_idx;
  input wire mshr_sfwd_ok;
  output wire sfwd_core_ok;

  // RESPONSE SLOT RESERVATIONS
  input wire mshr_fwd_resv;
  input wire mshr_sfwd_resv;
  output wire fwd_resv_any;

  // MERGE INTO LINE BUFFER B AT P4
  input wire pipe_p4_merge;
  input wire pipe_p4_merge_data;
  output wire merge_lbb;

  // OPCODE MAPPING
  // The pipeline sees only the four core opcodes. An I/O read and a
  // prefetch run as ReadShared and are told apart later by their source.
  assign req_mrg = (xbar_req_opcode == CL2_BOP_AMO) || (xbar_req_opcode == CL2_BOP_IO_WRITE) ||
      (xbar_req_opcode == CL2_BOP_IO_MERGE);

  always @(*) begin
    case (xbar_req_opcode)
      CL2_BOP_IO_READ:  req_opcode = CL2_REQ_READ_SHARED;
      CL2_BOP_IO_WRITE: req_opcode = CL2_REQ_READ_UNIQUE;
      CL2_BOP_IO_MERGE: req_opcode = CL2_REQ_CLEAN_UNIQUE;
      CL2_BOP_PREFETCH: req_opcode = CL2_REQ_READ_SHARED;
      default:          req_opcode = xbar_req_opcode[CL2_REQ_OP_W-1:0];
    endcase
  end

  // AMO CHECKS
  assign amo_unsupp = xbar_req_amo_op > CL2_AMO_MAXU;
  assign amo_misaligned = xbar_req_amo_size ? (xbar_req_offset != 3'd0) :
      (xbar_req_offset[1:0] != 2'd0);

  // SNOOP FORWARD
  // Only a core takes the owner's data straight from a snoop response.
  wire [CL2_SRC_W-1:0] sfwd_src = mshr_src_flat[pipe_p3_sfwd_idx*CL2_SRC_W+:CL2_SRC_W];

  assign sfwd_core_ok = mshr_sfwd_ok && (sfwd_src < CL2_SRC_IO);

  // SLOT RESERVATION
  // A fill and a snoop response each take a response slot.
  assign fwd_resv_any = mshr_fwd_resv || mshr_sfwd_resv;

  // MERGE WITH DATA
  assign merge_lbb = pipe_p4_merge && pipe_p4_merge_data;

endmodule
