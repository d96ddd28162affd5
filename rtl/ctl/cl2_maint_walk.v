// Maintenance offer register of one bank, with its flush walk and counts.
module cl2_maint_walk #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512
) (
    clk,
    rst_n,
    mnt_walk_start,
    mnt_load_valid,
    mnt_load_op,
    mnt_load_line,
    mnt_load_set,
    mnt_load_way,
    bank_mnt_take,
    bank_mnt_done,
    bank_mnt_status,
    mnt_req_valid,
    mnt_req_op,
    mnt_req_line,
    mnt_req_set,
    mnt_req_way,
    mnt_walk_idle,
    mnt_walk_sets,
    mnt_walk_error
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  /* verilator lint_off UNUSEDSIGNAL */  // the bank hash ignores bank bits above the bank count
  `include "cl2_defs.vh"
  `include "cl2_geom.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  // CONSTANTS
  localparam integer COUNT_W = CL2_ROW_W + 1;  // 0 to SETS * 16 operations
  localparam [CL2_ROW_W-1:0] LAST_ROW = {CL2_ROW_W{1'b1}};
  localparam [COUNT_W-1:0] COUNT_ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};

  // PORTS
  input wire clk;
  input wire rst_n;

  input wire mnt_walk_start;
  input wire mnt_load_valid;
  input wire [CL2_MOP_W-1:0] mnt_load_op;
  input wire [CL2_LA_W-1:0] mnt_load_line;
  input wire [CL2_SET_W-1:0] mnt_load_set;
  input wire [CL2_WAY_W-1:0] mnt_load_way;

  input wire bank_mnt_take;
  input wire bank_mnt_done;
  input wire [CL2_STATUS_W-1:0] bank_mnt_status;

  output reg mnt_req_valid;
  output reg [CL2_MOP_W-1:0] mnt_req_op;
  output reg [CL2_LA_W-1:0] mnt_req_line;
  output wire [CL2_SET_W-1:0] mnt_req_set;
  output wire [CL2_WAY_W-1:0] mnt_req_way;

  output wire mnt_walk_idle;
  output wire [CL2_SET_W:0] mnt_walk_sets;
  output reg mnt_walk_error;

  // OFFER
  // The walk offers every row, set by set and way by way within a set. The
  // next row is loaded in the cycle its predecessor is taken, so the bank
  // can take one operation per cycle.
  reg [CL2_ROW_W-1:0] row_q;  // {set, way}
  reg walking_q;
  reg walk_mode_q;  // completions count toward the flush

  wire take = mnt_req_valid && bank_mnt_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mnt_req_valid <= 1'b0;
      mnt_req_op    <= CL2_MOP_CLEAN_ADDR;
      mnt_req_line  <= {CL2_LA_W{1'b0}};
      row_q         <= {CL2_ROW_W{1'b0}};
      walking_q     <= 1'b0;
      walk_mode_q   <= 1'b0;
    end else if (mnt_walk_start) begin
      mnt_req_valid <= 1'b1;
      mnt_req_op    <= CL2_MOP_CLEAN_INV_WAY;
      mnt_req_line  <= {CL2_LA_W{1'b0}};
      row_q         <= {CL2_ROW_W{1'b0}};
      walking_q     <= 1'b1;
      walk_mode_q   <= 1'b1;
    end else if (mnt_load_valid) begin
      mnt_req_valid <= 1'b1;
      mnt_req_op    <= mnt_load_op;
      mnt_req_line  <= mnt_load_line;
      row_q         <= {mnt_load_set, mnt_load_way};
      walking_q     <= 1'b0;
      walk_mode_q   <= 1'b0;
    end else if (take) begin
      if (walking_q && (row_q != LAST_ROW)) begin
        row_q <= row_q + 1'b1;
      end else begin
        mnt_req_valid <= 1'b0;
        walking_q     <= 1'b0;
      end
    end
  end

  assign mnt_req_set = row_q[CL2_WAY_W+:CL2_SET_W];
  assign mnt_req_way = row_q[CL2_WAY_W-1:0];

  // OUTSTANDING AND FINISHED OPERATIONS
  // Completions carry no tag and may come in any order, so only their
  // number is kept.
  reg [COUNT_W-1:0] outstanding_q;
  reg [COUNT_W-1:0] finished_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q  <= {COUNT_W{1'b0}};
      finished_q     <= {COUNT_W{1'b0}};
      mnt_walk_error <= 1'b0;
    end else begin
      if (take && !bank_mnt_done) begin
        outstanding_q <= outstanding_q + COUNT_ONE;
      end else if (!take && bank_mnt_done) begin
        outstanding_q <= outstanding_q - COUNT_ONE;
      end
      if (mnt_walk_start) begin
        finished_q     <= {COUNT_W{1'b0}};
        mnt_walk_error <= 1'b0;
      end else if (bank_mnt_done && walk_mode_q) begin
        finished_q <= finished_q + COUNT_ONE;
        if (bank_mnt_status != CL2_STATUS_OKAY) begin
          mnt_walk_error <= 1'b1;
        end
      end
    end
  end

  assign mnt_walk_idle = !mnt_req_valid && (outstanding_q == {COUNT_W{1'b0}});
  assign mnt_walk_sets = finished_q[CL2_WAY_W+:CL2_SET_W+1];

endmodule
