interface cl2_core_if (
  input logic clk
);

  // LINK
  logic         link_core_ready;
  logic         link_l2_ready;

  // REQ
  logic         req_valid;
  logic [  1:0] req_opcode;
  logic [ 43:0] req_addr;
  logic [  5:0] req_txn;
  logic [  3:0] req_amo_op;
  logic         req_amo_size;
  logic [ 63:0] req_amo_data;
  logic         req_credit;

  // SNP
  logic         snp_valid;
  logic         snp_opcode;
  logic [ 37:0] snp_addr;
  logic [  7:0] snp_stag;
  logic         snp_credit;

  // SRSP
  logic         srsp_valid;
  logic [  2:0] srsp_opcode;
  logic [ 37:0] srsp_addr;
  logic [  7:0] srsp_stag;
  logic [  5:0] srsp_txn;
  logic         srsp_last;
  logic [255:0] srsp_data;
  logic         srsp_credit;

  // RSP
  logic         rsp_valid;
  logic [  2:0] rsp_opcode;
  logic [  1:0] rsp_status;
  logic [  5:0] rsp_txn;
  logic [  6:0] rsp_ctag;
  logic         rsp_half;
  logic         rsp_last;
  logic [255:0] rsp_data;
  logic         rsp_credit;

  // ACK
  logic         ack_valid;
  logic [  6:0] ack_ctag;
  logic         ack_credit;

endinterface
