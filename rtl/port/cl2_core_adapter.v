// Core port adapter: input registers, link handshake and channel queues.
module cl2_core_adapter #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512
) (
    clk,
    rst_n,
    ctl_init_done,
    core_link_core_ready,
    core_link_l2_ready,
    core_req_valid,
    core_req_opcode,
    core_req_addr,
    core_req_txn,
    core_req_amo_op,
    core_req_amo_size,
    core_req_amo_data,
    core_req_credit,
    core_snp_valid,
    core_snp_opcode,
    core_snp_addr,
    core_snp_stag,
    core_snp_credit,
    core_srsp_valid,
    core_srsp_opcode,
    core_srsp_addr,
    core_srsp_stag,
    core_srsp_txn,
    core_srsp_last,
    core_srsp_data,
    core_srsp_credit,
    core_rsp_valid,
    core_rsp_opcode,
    core_rsp_status,
    core_rsp_txn,
    core_rsp_ctag,
    core_rsp_half,
    core_rsp_last,
    core_rsp_data,
    core_rsp_credit,
    core_ack_valid,
    core_ack_ctag,
    core_ack_credit,
    adp_req_valid,
    adp_req_head,
    adp_req_alloc,
    adp_req_opcode,
    adp_req_addr,
    adp_req_txn,
    adp_req_amo_op,
    adp_req_amo_size,
    adp_req_amo_data,
    xbar_req_grant,
    xbar_rspd_valid,
    bank_rspd_opcode,
    bank_rspd_status,
    bank_rspd_txn,
    bank_rspd_ctag,
    bank_rspd_half,
    bank_rspd_last,
    bank_rspd_data,
    xbar_rspc_valid,
    bank_rspc_opcode,
    bank_rspc_status,
    bank_rspc_txn,
    bank_rspc_ctag,
    adp_rsp_free,
    adp_wback_free,
    xbar_snp_valid,
    bank_snp_opcode,
    bank_snp_addr,
    bank_snp_stag,
    adp_snp_ready,
    adp_srsp_valid,
    adp_srsp_bank,
    adp_srsp_opcode,
    adp_srsp_addr,
    adp_srsp_stag,
    adp_srsp_txn,
    adp_srsp_last,
    adp_srsp_data,
    xbar_srsp_take,
    adp_ack_valid,
    adp_ack_ctag
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, each unit uses a few
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer POOL = CL2_REQ_CREDITS;
  localparam integer POOL_W = 2;

  input wire clk;
  input wire rst_n;
  input wire ctl_init_done;

  // LINK
  input wire core_link_core_ready;
  output reg core_link_l2_ready;

  // REQ
  input wire core_req_valid;
  input wire [CL2_REQ_OP_W-1:0] core_req_opcode;
  input wire [CL2_PA_W-1:0] core_req_addr;
  input wire [CL2_TXN_W-1:0] core_req_txn;
  input wire [CL2_AMO_OP_W-1:0] core_req_amo_op;
  input wire core_req_amo_size;
  input wire [CL2_AMO_W-1:0] core_req_amo_data;
  output wire core_req_credit;

  // SNP
  output wire core_snp_valid;
  output wire [CL2_SNP_OP_W-1:0] core_snp_opcode;
  output wire [CL2_LA_W-1:0] core_snp_addr;
  output wire [CL2_STAG_W-1:0] core_snp_stag;
  input wire core_snp_credit;

  // SRSP
  input wire core_srsp_valid;
  input wire [CL2_SRSP_OP_W-1:0] core_srsp_opcode;
  input wire [CL2_LA_W-1:0] core_srsp_addr;
  input wire [CL2_STAG_W-1:0] core_srsp_stag;
  input wire [CL2_TXN_W-1:0] core_srsp_txn;
  input wire core_srsp_last;
  input wire [CL2_BEAT_W-1:0] core_srsp_data;
  output wire core_srsp_credit;

  // RSP
  output wire core_rsp_valid;
  output wire [CL2_RSP_OP_W-1:0] core_rsp_opcode;
  output wire [CL2_STATUS_W-1:0] core_rsp_status;
  output wire [CL2_TXN_W-1:0] core_rsp_txn;
  output wire [CL2_CTAG_W-1:0] core_rsp_ctag;
  output wire core_rsp_half;
  output wire core_rsp_last;
  output wire [CL2_BEAT_W-1:0] core_rsp_data;
  input wire core_rsp_credit;

  // ACK
  input wire core_ack_valid;
  input wire [CL2_CTAG_W-1:0] core_ack_ctag;
  output wire core_ack_credit;

  // REQUEST HEADS TO THE CROSSBAR
  output wire [BANKS-1:0] adp_req_valid;
  output wire [BANKS*POOL_W-1:0] adp_req_head;
  output wire [POOL-1:0] adp_req_alloc;
  output wire [BANKS*CL2_REQ_OP_W-1:0] adp_req_opcode;
  output wire [BANKS*CL2_PA_W-1:0] adp_req_addr;
  output wire [BANKS*CL2_TXN_W-1:0] adp_req_txn;
  output wire [BANKS*CL2_AMO_OP_W-1:0] adp_req_amo_op;
  output wire [BANKS-1:0] adp_req_amo_size;
  output wire [BANKS*CL2_AMO_W-1:0] adp_req_amo_data;
  input wire [BANKS-1:0] xbar_req_grant;

  // RESPONSES FROM THE BANKS
  input wire [BANKS-1:0] xbar_rspd_valid;
  input wire [BANKS*CL2_RSP_OP_W-1:0] bank_rspd_opcode;
  input wire [BANKS*CL2_STATUS_W-1:0] bank_rspd_status;
  input wire [BANKS*CL2_TXN_W-1:0] bank_rspd_txn;
  input wire [BANKS*CL2_CTAG_W-1:0] bank_rspd_ctag;
  input wire [BANKS-1:0] bank_rspd_half;
  input wire [BANKS-1:0] bank_rspd_last;
  input wire [BANKS*CL2_BEAT_W-1:0] bank_rspd_data;
  input wire [BANKS-1:0] xbar_rspc_valid;
  input wire [BANKS*CL2_RSP_OP_W-1:0] bank_rspc_opcode;
  input wire [BANKS*CL2_STATUS_W-1:0] bank_rspc_status;
  input wire [BANKS*CL2_TXN_W-1:0] bank_rspc_txn;
  input wire [BANKS*CL2_CTAG_W-1:0] bank_rspc_ctag;
  output wire [BANKS-1:0] adp_rsp_free;
  output wire [BANKS-1:0] adp_wback_free;

  // SNOOPS FROM THE BANKS
  input wire [BANKS-1:0] xbar_snp_valid;
  input wire [BANKS*CL2_SNP_OP_W-1:0] bank_snp_opcode;
  input wire [BANKS*CL2_LA_W-1:0] bank_snp_addr;
  input wire [BANKS*CL2_STAG_W-1:0] bank_snp_stag;
  output wire [BANKS-1:0] adp_snp_ready;

  // SNOOP RESPONSES TO THE BANKS
  output wire adp_srsp_valid;
  output wire [CL2_BANK_ID_W-1:0] adp_srsp_bank;
  output wire [CL2_SRSP_OP_W-1:0] adp_srsp_opcode;
  output wire [CL2_LA_W-1:0] adp_srsp_addr;
  output wire [CL2_STAG_W-1:0] adp_srsp_stag;
  output wire [CL2_TXN_W-1:0] adp_srsp_txn;
  output wire adp_srsp_last;
  output wire [CL2_BEAT_W-1:0] adp_srsp_data;
  input wire xbar_srsp_take;

  // COMPLETION ACKS TO THE BANKS
  output reg adp_ack_valid;
  output reg [CL2_CTAG_W-1:0] adp_ack_ctag;

  // INPUT REGISTERS
  reg core_ready_c1;
  reg req_valid_c1;
  reg [CL2_REQ_OP_W-1:0] req_opcode_c1;
  reg [CL2_PA_W-1:0] req_addr_c1;
  reg [CL2_TXN_W-1:0] req_txn_c1;
  reg [CL2_AMO_OP_W-1:0] req_amo_op_c1;
  reg req_amo_size_c1;
  reg [CL2_AMO_W-1:0] req_amo_data_c1;
  reg srsp_valid_c1;
  reg [CL2_SRSP_OP_W-1:0] srsp_opcode_c1;
  reg [CL2_LA_W-1:0] srsp_addr_c1;
  reg [CL2_STAG_W-1:0] srsp_stag_c1;
  reg [CL2_TXN_W-1:0] srsp_txn_c1;
  reg srsp_last_c1;
  reg snp_credit_c1;
  reg rsp_credit_c1;

  wire link_up;
  wire credit_open;
  wire [POOL_W-1:0] pool_release;
  wire srsp_release;

  // LINK
  // Transfers are taken only while both ready levels are high, so a core
  // still in reset cannot load the queues.
  assign link_up = core_link_l2_ready && core_ready_c1;

  // A core may return its first credit in the cycle its level rises, so the
  // credit inputs are gated with the levels of the same cycle, not link_up.
  assign credit_open = core_link_l2_ready && core_link_core_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_link_l2_ready <= 1'b0;
      core_ready_c1      <= 1'b0;
    end else begin
      core_link_l2_ready <= 1'b1;
      core_ready_c1      <= core_link_core_ready;
    end
  end

  // INPUT VALIDS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_c1  <= 1'b0;
      srsp_valid_c1 <= 1'b0;
      adp_ack_valid <= 1'b0;
      snp_credit_c1 <= 1'b0;
      rsp_credit_c1 <= 1'b0;
    end else begin
      req_valid_c1  <= core_req_valid && link_up;
      srsp_valid_c1 <= core_srsp_valid && link_up;
      adp_ack_valid <= core_ack_valid && link_up;
      snp_credit_c1 <= core_snp_credit && credit_open;
      rsp_credit_c1 <= core_rsp_credit && credit_open;
    end
  end

  // INPUT PAYLOADS
  always @(posedge clk) begin
    if (core_req_valid) begin
      req_opcode_c1   <= core_req_opcode;
      req_addr_c1     <= core_req_addr;
      req_txn_c1      <= core_req_txn;
      req_amo_op_c1   <= core_req_amo_op;
      req_amo_size_c1 <= core_req_amo_size;
      req_amo_data_c1 <= core_req_amo_data;
    end
    if (core_srsp_valid) begin
      srsp_opcode_c1 <= core_srsp_opcode;
      srsp_addr_c1   <= core_srsp_addr;
      srsp_stag_c1   <= core_srsp_stag;
      srsp_txn_c1    <= core_srsp_txn;
      srsp_last_c1   <= core_srsp_last;
    end
    if (core_ack_valid) begin
      adp_ack_ctag <= core_ack_ctag;
    end
  end

  // REQUEST POOL
  cl2_req_pool #(
      .BANKS(BANKS),
      .SETS (SETS)
  ) u_req_pool (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_valid_c1    (req_valid_c1),
      .req_opcode_c1   (req_opcode_c1),
      .req_addr_c1     (req_addr_c1),
      .req_txn_c1      (req_txn_c1),
      .req_amo_op_c1   (req_amo_op_c1),
      .req_amo_size_c1 (req_amo_size_c1),
      .req_amo_data_c1 (req_amo_data_c1),
      .adp_req_valid   (adp_req_valid),
      .adp_req_head    (adp_req_head),
      .adp_req_opcode  (adp_req_opcode),
      .adp_req_addr    (adp_req_addr),
      .adp_req_txn     (adp_req_txn),
      .adp_req_amo_op  (adp_req_amo_op),
      .adp_req_amo_size(adp_req_amo_size),
      .adp_req_amo_data(adp_req_amo_data),
      .adp_req_alloc   (adp_req_alloc),
      .xbar_req_grant  (xbar_req_grant),
      .pool_release    (pool_release)
  );

  // RESPONSE QUEUE
  cl2_rsp_queue #(
      .BANKS(BANKS)
  ) u_rsp_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .link_up         (link_up),
      .rsp_credit_c1   (rsp_credit_c1),
      .xbar_rspd_valid (xbar_rspd_valid),
      .bank_rspd_opcode(bank_rspd_opcode),
      .bank_rspd_status(bank_rspd_status),
      .bank_rspd_txn   (bank_rspd_txn),
      .bank_rspd_ctag  (bank_rspd_ctag),
      .bank_rspd_half  (bank_rspd_half),
      .bank_rspd_last  (bank_rspd_last),
      .bank_rspd_data  (bank_rspd_data),
      .xbar_rspc_valid (xbar_rspc_valid),
      .bank_rspc_opcode(bank_rspc_opcode),
      .bank_rspc_status(bank_rspc_status),
      .bank_rspc_txn   (bank_rspc_txn),
      .bank_rspc_ctag  (bank_rspc_ctag),
      .adp_rsp_free    (adp_rsp_free),
      .adp_wback_free  (adp_wback_free),
      .core_rsp_valid  (core_rsp_valid),
      .core_rsp_opcode (core_rsp_opcode),
      .core_rsp_status (core_rsp_status),
      .core_rsp_txn    (core_rsp_txn),
      .core_rsp_ctag   (core_rsp_ctag),
      .core_rsp_half   (core_rsp_half),
      .core_rsp_last   (core_rsp_last),
      .core_rsp_data   (core_rsp_data)
  );

  // SNOOP SLOTS
  cl2_snp_queue #(
      .BANKS(BANKS)
  ) u_snp_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .link_up        (link_up),
      .snp_credit_c1  (snp_credit_c1),
      .xbar_snp_valid (xbar_snp_valid),
      .bank_snp_opcode(bank_snp_opcode),
      .bank_snp_addr  (bank_snp_addr),
      .bank_snp_stag  (bank_snp_stag),
      .adp_snp_ready  (adp_snp_ready),
      .core_snp_valid (core_snp_valid),
      .core_snp_opcode(core_snp_opcode),
      .core_snp_addr  (core_snp_addr),
      .core_snp_stag  (core_snp_stag)
  );

  // SNOOP RESPONSE FIFO
  cl2_srsp_fifo #(
      .BANKS(BANKS),
      .SETS (SETS)
  ) u_srsp_fifo (
      .clk            (clk),
      .rst_n          (rst_n),
      .snp_sent       (core_snp_valid),
      .snp_sent_stag  (core_snp_stag),
      .snp_sent_line  (core_snp_addr),
      .srsp_valid_c1  (srsp_valid_c1),
      .srsp_opcode_c1 (srsp_opcode_c1),
      .srsp_addr_c1   (srsp_addr_c1),
      .srsp_stag_c1   (srsp_stag_c1),
      .srsp_txn_c1    (srsp_txn_c1),
      .srsp_last_c1   (srsp_last_c1),
      .srsp_beat_valid(core_srsp_valid && link_up),
      .srsp_beat_data (core_srsp_data),
      .adp_srsp_valid (adp_srsp_valid),
      .adp_srsp_bank  (adp_srsp_bank),
      .adp_srsp_opcode(adp_srsp_opcode),
      .adp_srsp_addr  (adp_srsp_addr),
      .adp_srsp_stag  (adp_srsp_stag),
      .adp_srsp_txn   (adp_srsp_txn),
      .adp_srsp_last  (adp_srsp_last),
      .adp_srsp_data  (adp_srsp_data),
      .xbar_srsp_take (xbar_srsp_take),
      .srsp_release   (srsp_release)
  );

  // CREDIT RETURN
  // Request credits wait for tag initialization in every bank.
  cl2_credit_return #(
      .INIT (CL2_REQ_CREDITS),
      .CNT_W(CL2_CREDIT_W),
      .INC_W(POOL_W)
  ) u_req_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (link_up && ctl_init_done),
      .release_count(pool_release),
      .credit       (core_req_credit)
  );

  cl2_credit_return #(
      .INIT (CL2_SRSP_CREDITS),
      .CNT_W(CL2_CREDIT_W),
      .INC_W(1)
  ) u_srsp_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (link_up),
      .release_count(srsp_release),
      .credit       (core_srsp_credit)
  );

  cl2_credit_return #(
      .INIT (CL2_ACK_CREDITS),
      .CNT_W(CL2_CREDIT_W),
      .INC_W(1)
  ) u_ack_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (link_up),
      .release_count(adp_ack_valid),
      .credit       (core_ack_credit)
  );

endmodule
