// Snoop slots of one core port, one per bank, drained round-robin.
module cl2_snp_queue #(
    parameter integer BANKS = 4
) (
    clk,
    rst_n,
    link_up,
    snp_credit_c1,
    xbar_snp_valid,
    bank_snp_opcode,
    bank_snp_addr,
    bank_snp_stag,
    adp_snp_ready,
    core_snp_valid,
    core_snp_opcode,
    core_snp_addr,
    core_snp_stag
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, each unit uses a few
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BANK_IDX_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam integer OP_W = CL2_SNP_OP_W;
  localparam integer LA_W = CL2_LA_W;
  localparam integer STAG_W = CL2_STAG_W;

  input wire clk;
  input wire rst_n;
  input wire link_up;
  input wire snp_credit_c1;

  // BANK SIDE
  input wire [BANKS-1:0] xbar_snp_valid;
  input wire [BANKS*OP_W-1:0] bank_snp_opcode;
  input wire [BANKS*LA_W-1:0] bank_snp_addr;
  input wire [BANKS*STAG_W-1:0] bank_snp_stag;
  output reg [BANKS-1:0] adp_snp_ready;

  // CORE PORT
  output reg core_snp_valid;
  output reg [OP_W-1:0] core_snp_opcode;
  output reg [LA_W-1:0] core_snp_addr;
  output reg [STAG_W-1:0] core_snp_stag;

  reg [BANKS-1:0] slot_valid;
  reg [BANKS*OP_W-1:0] slot_opcode;
  reg [BANKS*LA_W-1:0] slot_addr;
  reg [BANKS*STAG_W-1:0] slot_stag;
  reg [CL2_CREDIT_W-1:0] snp_credits;
  reg [BANK_IDX_W-1:0] rr_bank;

  reg send;
  reg [BANK_IDX_W-1:0] pick;
  reg [BANK_IDX_W-1:0] idx;
  reg [BANKS-1:0] drain;
  reg [BANKS-1:0] valid_next;


  // ROUND-ROBIN PICK
  always @(*) begin : snoop_pick
    integer o;

    send = link_up && snp_credits != {CL2_CREDIT_W{1'b0}} && slot_valid != {BANKS{1'b0}};
    pick = rr_bank;
    for (o = BANKS - 1; o >= 0; o = o - 1) begin
      idx = rr_bank + o[BANK_IDX_W-1:0];
      if (slot_valid[idx]) begin
        pick = idx;
      end
    end
    drain = {BANKS{1'b0}};
    drain[pick] = send;
    valid_next = (slot_valid & ~drain) | xbar_snp_valid;
  end

  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid     <= {BANKS{1'b0}};
      adp_snp_ready  <= {BANKS{1'b0}};
      snp_credits    <= {CL2_CREDIT_W{1'b0}};
      rr_bank        <= {BANK_IDX_W{1'b0}};
      core_snp_valid <= 1'b0;
    end else begin
      slot_valid    <= valid_next;
      adp_snp_ready <= ~valid_next;
      if (!link_up) begin
        snp_credits <= {CL2_CREDIT_W{1'b0}};
      end else begin
        snp_credits <= snp_credits + {{(CL2_CREDIT_W - 1) {1'b0}}, snp_credit_c1}
            - {{(CL2_CREDIT_W - 1) {1'b0}}, send};
      end
      if (send) begin
        rr_bank <= (BANKS > 1) ? pick + 1'b1 : {BANK_IDX_W{1'b0}};
      end
      core_snp_valid <= send;
    end
  end

  // PAYLOAD
  always @(posedge clk) begin : slot_write
    integer b;

    for (b = 0; b < BANKS; b = b + 1) begin
      if (xbar_snp_valid[b]) begin
        slot_opcode[b*OP_W+:OP_W]   <= bank_snp_opcode[b*OP_W+:OP_W];
        slot_addr[b*LA_W+:LA_W]     <= bank_snp_addr[b*LA_W+:LA_W];
        slot_stag[b*STAG_W+:STAG_W] <= bank_snp_stag[b*STAG_W+:STAG_W];
      end
    end
    if (send) begin
      core_snp_opcode <= slot_opcode[pick*OP_W+:OP_W];
      core_snp_addr   <= slot_addr[pick*LA_W+:LA_W];
      core_snp_stag   <= slot_stag[pick*STAG_W+:STAG_W];
    end
  end

endmodule
