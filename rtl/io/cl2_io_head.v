// Request heads of the I/O port, one per bank, alternating between reads and writes.
module cl2_io_head #(
    parameter integer BANKS     = 4,
    parameter integer RD_SLOT_W = 5,
    parameter integer WR_SLOT_W = 2
) (
    clk,
    rst_n,
    rd_cand_valid,
    rd_cand_slot,
    rd_head_addr,
    wr_cand_valid,
    wr_cand_slot,
    wr_head_full,
    wr_head_addr,
    wr_head_burst,
    wr_head_strb,
    head_rd_slot,
    head_wr_slot,
    rd_head,
    rd_issue,
    wr_head,
    wr_load,
    wr_issue,
    iop_req_valid,
    iop_req_opcode,
    iop_req_addr,
    iop_req_txn,
    iop_req_wstrb,
    xbar_req_grant
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, each unit uses a few
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BURST_W = 3;

  input wire clk;
  input wire rst_n;

  // CANDIDATES
  input wire [BANKS-1:0] rd_cand_valid;
  input wire [BANKS*RD_SLOT_W-1:0] rd_cand_slot;
  input wire [BANKS*CL2_PA_W-1:0] rd_head_addr;
  input wire [BANKS-1:0] wr_cand_valid;
  input wire [BANKS*WR_SLOT_W-1:0] wr_cand_slot;
  input wire [BANKS-1:0] wr_head_full;
  input wire [BANKS*CL2_PA_W-1:0] wr_head_addr;
  input wire [BANKS*BURST_W-1:0] wr_head_burst;
  input wire [BANKS*CL2_STRB_W-1:0] wr_head_strb;

  // HEADS TO THE HALVES
  output reg [BANKS*RD_SLOT_W-1:0] head_rd_slot;
  output reg [BANKS*WR_SLOT_W-1:0] head_wr_slot;
  output wire [BANKS-1:0] rd_head;  // the head of the bank is a read
  output wire [BANKS-1:0] rd_issue;  // the read head of the bank is granted
  output wire [BANKS-1:0] wr_head;
  output wire [BANKS-1:0] wr_load;  // the write candidate becomes the head
  output wire [BANKS-1:0] wr_issue;

  // HEADS TO THE CROSSBAR
  output reg [BANKS-1:0] iop_req_valid;
  output reg [BANKS*CL2_BOP_W-1:0] iop_req_opcode;
  output reg [BANKS*CL2_PA_W-1:0] iop_req_addr;
  output reg [BANKS*CL2_TXN_W-1:0] iop_req_txn;
  output reg [BANKS*CL2_STRB_W-1:0] iop_req_wstrb;
  input wire [BANKS-1:0] xbar_req_grant;

  reg [BANKS-1:0] head_write;
  reg [BANKS-1:0] prefer_write;
  reg [BANKS-1:0] pick_write;
  reg [BANKS-1:0] pick_any;
  reg [BANKS-1:0] head_load;

  assign rd_head  = iop_req_valid & ~head_write;
  assign rd_issue = xbar_req_grant & iop_req_valid & ~head_write;
  assign wr_head  = iop_req_valid & head_write;
  assign wr_load  = head_load & pick_write;
  assign wr_issue = xbar_req_grant & iop_req_valid & head_write;

  // HEAD PER BANK
  // A head stays until it is granted. A new head alternates between reads
  // and writes when both wait.
  always @(*) begin : head_pick
    integer b;

    for (b = 0; b < BANKS; b = b + 1) begin
      pick_write[b] = wr_cand_valid[b] && (!rd_cand_valid[b] || prefer_write[b]);
      pick_any[b]   = wr_cand_valid[b] || rd_cand_valid[b];
      head_load[b]  = !iop_req_valid[b] || xbar_req_grant[b];
    end
  end

  always @(posedge clk or negedge rst_n) begin : head_state
    integer b;

    if (!rst_n) begin
      iop_req_valid <= {BANKS{1'b0}};
      head_write    <= {BANKS{1'b0}};
      head_rd_slot  <= {(BANKS * RD_SLOT_W) {1'b0}};
      head_wr_slot  <= {(BANKS * WR_SLOT_W) {1'b0}};
      prefer_write  <= {BANKS{1'b0}};
    end else begin
      for (b = 0; b < BANKS; b = b + 1) begin
        if (head_load[b]) begin
          iop_req_valid[b] <= pick_any[b];
          head_write[b] <= pick_write[b];
          head_rd_slot[b*RD_SLOT_W+:RD_SLOT_W] <= rd_cand_slot[b*RD_SLOT_W+:RD_SLOT_W];
          head_wr_slot[b*WR_SLOT_W+:WR_SLOT_W] <= wr_cand_slot[b*WR_SLOT_W+:WR_SLOT_W];
        end
        if (iop_req_valid[b] && xbar_req_grant[b]) begin
          prefer_write[b] <= !head_write[b];
        end
      end
    end
  end

  // HEAD PAYLOAD
  always @(*) begin : head_payload
    integer b;

    for (b = 0; b < BANKS; b = b + 1) begin
      if (head_write[b]) begin
        iop_req_opcode[b*CL2_BOP_W+:CL2_BOP_W] = wr_head_full[b] ? CL2_BOP_IO_WRITE
            : CL2_BOP_IO_MERGE;
        iop_req_addr[b*CL2_PA_W+:CL2_PA_W] = wr_head_addr[b*CL2_PA_W+:CL2_PA_W];
        iop_req_txn[b*CL2_TXN_W+:CL2_TXN_W] = {
          {(CL2_TXN_W - BURST_W) {1'b0}}, wr_head_burst[b*BURST_W+:BURST_W]
        };
        iop_req_wstrb[b*CL2_STRB_W+:CL2_STRB_W] = wr_head_strb[b*CL2_STRB_W+:CL2_STRB_W];
      end else begin
        iop_req_opcode[b*CL2_BOP_W+:CL2_BOP_W] = CL2_BOP_IO_READ;
        iop_req_addr[b*CL2_PA_W+:CL2_PA_W] = rd_head_addr[b*CL2_PA_W+:CL2_PA_W];
        iop_req_txn[b*CL2_TXN_W+:CL2_TXN_W] = {CL2_TXN_W{1'b0}};
        iop_req_txn[b*CL2_TXN_W+:RD_SLOT_W] = head_rd_slot[b*RD_SLOT_W+:RD_SLOT_W];
        iop_req_wstrb[b*CL2_STRB_W+:CL2_STRB_W] = {CL2_STRB_W{1'b0}};
      end
    end
  end

endmodule
