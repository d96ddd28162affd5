// Patrol scrubber of one bank, sharing the maintenance port behind the sequencer.
module cl2_scrub #(
    parameter integer SETS       = 512,
    parameter integer INTERVAL_W = 24,
    parameter integer PASS_W     = 16
) (
    clk,
    rst_n,
    bank_init_done,
    ctl_scrub_interval,
    seq_req_valid,
    seq_req_op,
    seq_req_line,
    seq_req_set,
    seq_req_way,
    scr_seq_take,
    mnt_req_valid,
    mnt_req_op,
    mnt_req_line,
    mnt_req_set,
    mnt_req_way,
    bank_mnt_take,
    scr_pass_count
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SET_W = $clog2(SETS);
  localparam integer ROW_W = SET_W + CL2_WAY_W;
  localparam [ROW_W-1:0] LAST_ROW = {ROW_W{1'b1}};
  localparam [INTERVAL_W-1:0] ELAPSED_MAX = {INTERVAL_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire bank_init_done;
  input wire [INTERVAL_W-1:0] ctl_scrub_interval;  // cycles between operations, 0 stops

  // SEQUENCER SIDE
  input wire seq_req_valid;
  input wire [CL2_MOP_W-1:0] seq_req_op;
  input wire [CL2_LA_W-1:0] seq_req_line;
  input wire [SET_W-1:0] seq_req_set;
  input wire [CL2_WAY_W-1:0] seq_req_way;
  output wire scr_seq_take;

  // BANK MAINTENANCE PORT
  output wire mnt_req_valid;
  output wire [CL2_MOP_W-1:0] mnt_req_op;
  output wire [CL2_LA_W-1:0] mnt_req_line;
  output wire [SET_W-1:0] mnt_req_set;
  output wire [CL2_WAY_W-1:0] mnt_req_way;
  input wire bank_mnt_take;

  output reg [PASS_W-1:0] scr_pass_count;

  // PORT SHARING
  // The sequencer wins a free port. A scrub already offered stays on the port
  // until taken, so the bank never sees an offer withdrawn.
  //
  // The bank takes only an offer that was on the port in the cycle before,
  // and never in two cycles in a row, so offered tells which one it took.
  // This keeps seq_req_valid off scr_seq_take.
  reg want;
  reg offered;
  reg [ROW_W-1:0] row;

  wire scrub_on_port = want && (offered || !seq_req_valid);
  wire scrub_take = offered && bank_mnt_take;

  assign mnt_req_valid = want || seq_req_valid;
  assign mnt_req_op = scrub_on_port ? CL2_MOP_SCRUB_WAY : seq_req_op;
  assign mnt_req_line = seq_req_line;
  assign mnt_req_set = scrub_on_port ? row[ROW_W-1:CL2_WAY_W] : seq_req_set;
  assign mnt_req_way = scrub_on_port ? row[CL2_WAY_W-1:0] : seq_req_way;
  assign scr_seq_take = bank_mnt_take && !offered;

  // INTERVAL TIMER
  // elapsed is 1 in the cycle after a take, so an offer follows a take by
  // exactly ctl_scrub_interval cycles when the port is free. The take only
  // selects between precomputed results, because bank_mnt_take comes late in
  // the cycle.
  reg [INTERVAL_W-1:0] elapsed;

  wire [INTERVAL_W-1:0] elapsed_step = (elapsed == ELAPSED_MAX) ? ELAPSED_MAX : elapsed + 1'b1;
  wire interval_on = ctl_scrub_interval != {INTERVAL_W{1'b0}};
  wire due_after_step = bank_init_done && interval_on && (elapsed_step >= ctl_scrub_interval);
  wire due_after_take = ctl_scrub_interval == {{(INTERVAL_W - 1) {1'b0}}, 1'b1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elapsed <= {INTERVAL_W{1'b0}};
      want    <= 1'b0;
      offered <= 1'b0;
    end else begin
      if (!bank_init_done) begin
        elapsed <= {INTERVAL_W{1'b0}};
      end else if (scrub_take) begin
        elapsed <= {{(INTERVAL_W - 1) {1'b0}}, 1'b1};
      end else begin
        elapsed <= elapsed_step;
      end
      want    <= scrub_take ? due_after_take : (want || due_after_step);
      offered <= scrub_on_port && !bank_mnt_take;
    end
  end

  // WALK
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row            <= {ROW_W{1'b0}};
      scr_pass_count <= {PASS_W{1'b0}};
    end else if (scrub_take) begin
      row <= row + 1'b1;
      if (row == LAST_ROW) begin
        scr_pass_count <= scr_pass_count + 1'b1;
      end
    end
  end

endmodule
