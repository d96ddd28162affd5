// Request pool of one core port with an oldest-entry head per bank.
module cl2_req_pool #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512
) (
    clk,
    rst_n,
    req_valid_c1,
    req_opcode_c1,
    req_addr_c1,
    req_txn_c1,
    req_amo_op_c1,
    req_amo_size_c1,
    req_amo_data_c1,
    adp_req_valid,
    adp_req_head,
    adp_req_opcode,
    adp_req_addr,
    adp_req_txn,
    adp_req_amo_op,
    adp_req_amo_size,
    adp_req_amo_data,
    adp_req_alloc,
    xbar_req_grant,
    pool_release
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, each unit uses a few
  /* verilator lint_off UNUSEDSIGNAL */  // hash helpers read only some address bits
  `include "cl2_defs.vh"
  `include "cl2_geom.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer POOL = CL2_REQ_CREDITS;
  localparam integer POOL_W = 2;
  localparam integer BANK_ID_W = CL2_BANK_ID_W;

  input wire clk;
  input wire rst_n;

  // REGISTERED CORE REQUEST
  input wire req_valid_c1;
  input wire [CL2_REQ_OP_W-1:0] req_opcode_c1;
  input wire [CL2_PA_W-1:0] req_addr_c1;
  input wire [CL2_TXN_W-1:0] req_txn_c1;
  input wire [CL2_AMO_OP_W-1:0] req_amo_op_c1;
  input wire req_amo_size_c1;
  input wire [CL2_AMO_W-1:0] req_amo_data_c1;

  // PER-BANK HEADS
  output reg [BANKS-1:0] adp_req_valid;
  output reg [BANKS*POOL_W-1:0] adp_req_head;
  output wire [BANKS*CL2_REQ_OP_W-1:0] adp_req_opcode;
  output wire [BANKS*CL2_PA_W-1:0] adp_req_addr;
  output wire [BANKS*CL2_TXN_W-1:0] adp_req_txn;
  output wire [BANKS*CL2_AMO_OP_W-1:0] adp_req_amo_op;
  output wire [BANKS-1:0] adp_req_amo_size;
  output wire [BANKS*CL2_AMO_W-1:0] adp_req_amo_data;
  output wire [POOL-1:0] adp_req_alloc;
  input wire [BANKS-1:0] xbar_req_grant;

  // CREDIT RELEASE
  output wire [POOL_W-1:0] pool_release;

  // ENTRIES
  reg [POOL-1:0] entry_valid;
  reg [POOL*BANK_ID_W-1:0] entry_bank;
  reg [POOL*CL2_REQ_OP_W-1:0] entry_opcode;
  reg [POOL*CL2_PA_W-1:0] entry_addr;
  reg [POOL*CL2_TXN_W-1:0] entry_txn;
  reg [POOL*CL2_AMO_OP_W-1:0] entry_amo_op;
  reg [POOL-1:0] entry_amo_size;
  reg [POOL*CL2_AMO_W-1:0] entry_amo_data;
  reg [POOL*POOL-1:0] entry_older;  // [i*POOL+j] entry i arrived before j

  reg [POOL-1:0] alloc;
  reg [POOL-1:0] remove;
  reg [POOL-1:0] valid_next;
  reg [POOL*POOL-1:0] older_next;
  reg [BANKS-1:0] head_valid_next;
  reg [BANKS*POOL_W-1:0] head_next;
  reg [POOL-1:0] bank_match;
  reg is_head;
  reg [POOL_W-1:0] release_sum;
  wire [BANK_ID_W-1:0] req_bank_c1;


  assign req_bank_c1 = cl2_bank_of(req_addr_c1[CL2_PA_W-1:CL2_OFFSET_W]);

  // FREE ENTRY AND GRANTED ENTRIES
  always @(*) begin : free_entry
    integer i;
    integer b;

    alloc = {POOL{1'b0}};
    for (i = POOL - 1; i >= 0; i = i - 1) begin
      if (!entry_valid[i]) begin
        alloc    = {POOL{1'b0}};
        alloc[i] = req_valid_c1;
      end
    end

    remove = {POOL{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      for (i = 0; i < POOL; i = i + 1) begin
        if (xbar_req_grant[b] && adp_req_head[b*POOL_W+:POOL_W] == i[POOL_W-1:0]) begin
          remove[i] = 1'b1;
        end
      end
    end

    release_sum = {POOL_W{1'b0}};
    for (i = 0; i < POOL; i = i + 1) begin
      release_sum = release_sum + {{(POOL_W - 1) {1'b0}}, remove[i]};
    end
  end

  // NEXT AGE ORDER
  always @(*) begin : age_order
    integer i;
    integer j;

    valid_next = (entry_valid & ~remove) | alloc;
    older_next = entry_older;
    for (i = 0; i < POOL; i = i + 1) begin
      for (j = 0; j < POOL; j = j + 1) begin
        if (i != j) begin
          if (alloc[j]) begin
            older_next[i*POOL+j] = 1'b1;
          end else if (alloc[i]) begin
            older_next[i*POOL+j] = 1'b0;
          end
        end
      end
    end
  end

  // NEXT HEAD PER BANK
  always @(*) begin : head_select
    integer i;
    integer j;
    integer b;

    head_valid_next = {BANKS{1'b0}};
    head_next       = {(BANKS * POOL_W) {1'b0}};
    bank_match      = {POOL{1'b0}};
    is_head         = 1'b0;
    for (b = 0; b < BANKS; b = b + 1) begin
      for (i = 0; i < POOL; i = i + 1) begin
        if (alloc[i]) begin
          bank_match[i] = req_bank_c1 == b[BANK_ID_W-1:0];
        end else begin
          bank_match[i] = valid_next[i] && entry_bank[i*BANK_ID_W+:BANK_ID_W] == b[BANK_ID_W-1:0];
        end
      end
      for (i = 0; i < POOL; i = i + 1) begin
        is_head = bank_match[i];
        for (j = 0; j < POOL; j = j + 1) begin
          if (i != j && bank_match[j] && !older_next[i*POOL+j]) begin
            is_head = 1'b0;
          end
        end
        if (is_head) begin
          head_valid_next[b]          = 1'b1;
          head_next[b*POOL_W+:POOL_W] = i[POOL_W-1:0];
        end
      end
    end
  end

  // CONTROL STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid   <= {POOL{1'b0}};
      entry_older   <= {(POOL * POOL) {1'b0}};
      adp_req_valid <= {BANKS{1'b0}};
      adp_req_head  <= {(BANKS * POOL_W) {1'b0}};
    end else begin
      entry_valid   <= valid_next;
      entry_older   <= older_next;
      adp_req_valid <= head_valid_next;
      adp_req_head  <= head_next;
    end
  end

  // PAYLOAD
  always @(posedge clk) begin : entry_write
    integer i;

    for (i = 0; i < POOL; i = i + 1) begin
      if (alloc[i]) begin
        entry_bank[i*BANK_ID_W+:BANK_ID_W]         <= req_bank_c1;
        entry_opcode[i*CL2_REQ_OP_W+:CL2_REQ_OP_W] <= req_opcode_c1;
        entry_addr[i*CL2_PA_W+:CL2_PA_W]           <= req_addr_c1;
        entry_txn[i*CL2_TXN_W+:CL2_TXN_W]          <= req_txn_c1;
        entry_amo_op[i*CL2_AMO_OP_W+:CL2_AMO_OP_W] <= req_amo_op_c1;
        entry_amo_size[i]                          <= req_amo_size_c1;
        entry_amo_data[i*CL2_AMO_W+:CL2_AMO_W]     <= req_amo_data_c1;
      end
    end
  end

  // HEAD PAYLOAD
  genvar gb;
  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_head
      wire [POOL_W-1:0] head = adp_req_head[gb*POOL_W+:POOL_W];
      assign adp_req_opcode[gb*CL2_REQ_OP_W+:CL2_REQ_OP_W] = entry_opcode[head*CL2_REQ_OP_W+:CL2_REQ_OP_W];
      assign adp_req_addr[gb*CL2_PA_W+:CL2_PA_W] = entry_addr[head*CL2_PA_W+:CL2_PA_W];
      assign adp_req_txn[gb*CL2_TXN_W+:CL2_TXN_W] = entry_txn[head*CL2_TXN_W+:CL2_TXN_W];
      assign adp_req_amo_op[gb*CL2_AMO_OP_W+:CL2_AMO_OP_W] = entry_amo_op[head*CL2_AMO_OP_W+:CL2_AMO_OP_W];
      assign adp_req_amo_size[gb] = entry_amo_size[head];
      assign adp_req_amo_data[gb*CL2_AMO_W+:CL2_AMO_W] = entry_amo_data[head*CL2_AMO_W+:CL2_AMO_W];
    end
  endgenerate

  assign adp_req_alloc = alloc;
  assign pool_release  = release_sum;

endmodule
