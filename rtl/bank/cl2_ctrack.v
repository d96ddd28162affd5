// Completion tracker, one entry per grant in flight until its CompAck.
module cl2_ctrack #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512
) (
    clk,
    rst_n,
    pipe_p0_alloc_trk,
    pipe_p0_alloc_trk_idx,
    trk_free_idx,
    trk_free_ok,
    pipe_p4_trk_act,
    pipe_p4_trk_idx,
    pipe_p4_line,
    pipe_p4_trk_core,
    pipe_p4_trk_free,
    mshr_fwd_go,
    mshr_fwd_tracker,
    mshr_fwd_line,
    mshr_fwd_core,
    xbar_ack_valid,
    xbar_ack_tracker,
    snp_query_line,
    trk_block,
    trk_reserved,
    trk_active
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  /* verilator lint_off UNUSEDSIGNAL */  // the bank hash ignores bank bits above the bank count
  `include "cl2_defs.vh"
  `include "cl2_geom.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  // PORTS
  input wire clk;
  input wire rst_n;

  // RESERVATION AT P0
  input wire pipe_p0_alloc_trk;
  input wire [CL2_TRACKER_W-1:0] pipe_p0_alloc_trk_idx;
  output reg [CL2_TRACKER_W-1:0] trk_free_idx;
  output wire trk_free_ok;

  // ACTIVATION AT THE GRANT
  input wire pipe_p4_trk_act;
  input wire [CL2_TRACKER_W-1:0] pipe_p4_trk_idx;
  input wire [CL2_LA_W-1:0] pipe_p4_line;
  input wire [CL2_CORE_W-1:0] pipe_p4_trk_core;
  input wire pipe_p4_trk_free;
  input wire mshr_fwd_go;
  input wire [CL2_TRACKER_W-1:0] mshr_fwd_tracker;
  input wire [CL2_LA_W-1:0] mshr_fwd_line;
  input wire [CL2_CORE_W-1:0] mshr_fwd_core;

  // COMPACK
  input wire [CL2_NCORE-1:0] xbar_ack_valid;
  input wire [CL2_NCORE*CL2_TRACKER_W-1:0] xbar_ack_tracker;

  // SNOOP HOLD QUERY
  input wire [CL2_LA_W-1:0] snp_query_line;
  output reg [CL2_NCORE-1:0] trk_block;

  // STATE FOR CHECKERS
  output wire [CL2_TRACKERS-1:0] trk_reserved;
  output wire [CL2_TRACKERS-1:0] trk_active;

  reg     [CL2_TRACKERS-1:0] resv_q;
  reg     [CL2_TRACKERS-1:0] act_q;
  reg     [    CL2_LA_W-1:0] line_q [0:CL2_TRACKERS-1];
  reg     [  CL2_CORE_W-1:0] core_q [0:CL2_TRACKERS-1];

  // FREE ENTRY
  integer                    i;

  always @(*) begin
    trk_free_idx = {CL2_TRACKER_W{1'b0}};
    for (i = CL2_TRACKERS - 1; i >= 0; i = i - 1) begin
      if (!resv_q[i]) begin
        trk_free_idx = i[CL2_TRACKER_W-1:0];
      end
    end
  end

  // RELEASES
  // The count is a balanced adder tree, heap ordered with the entries as
  // leaves, because a chain of 32 increments sits behind the CompAck inputs.
  function [CL2_TRACKER_W:0] count_ones;
    input [CL2_TRACKERS-1:0] vector;
    reg [CL2_TRACKER_W:0] sum[0:2*CL2_TRACKERS-2];
    integer n;
    begin
      for (n = 0; n < CL2_TRACKERS; n = n + 1) begin
        sum[CL2_TRACKERS-1+n] = {{CL2_TRACKER_W{1'b0}}, vector[n]};
      end
      for (n = CL2_TRACKERS - 2; n >= 0; n = n - 1) begin
        sum[n] = sum[2*n+1] + sum[2*n+2];
      end
      count_ones = sum[0];
    end
  endfunction

  reg [CL2_TRACKERS-1:0] release_vec;
  reg [ CL2_TRACKER_W:0] release_cnt;

  always @(*) begin
    release_vec = {CL2_TRACKERS{1'b0}};
    for (i = 0; i < CL2_NCORE; i = i + 1) begin
      if (xbar_ack_valid[i]) begin
        release_vec[xbar_ack_tracker[i*CL2_TRACKER_W+:CL2_TRACKER_W]] = 1'b1;
      end
    end
    if (pipe_p4_trk_free) begin
      release_vec[pipe_p4_trk_idx] = 1'b1;
    end
    release_vec = release_vec & resv_q;
    release_cnt = count_ones(release_vec);
  end

  // FREE COUNT
  // Releases reach the count one cycle late to keep the CompAck inputs off
  // the counter adder. The free check ORs in this cycle's releases instead,
  // which is exact while no entry is reserved with the count at zero.
  reg [CL2_TRACKER_W:0] free_cnt_q;  // free entries, less those in release_cnt_q
  reg [CL2_TRACKER_W:0] release_cnt_q;
  wire [CL2_TRACKER_W:0] free_cnt_next = free_cnt_q + release_cnt_q -
      {{CL2_TRACKER_W{1'b0}}, pipe_p0_alloc_trk};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_cnt_q    <= CL2_TRACKERS[CL2_TRACKER_W:0];
      release_cnt_q <= {(CL2_TRACKER_W + 1) {1'b0}};
    end else begin
      free_cnt_q    <= free_cnt_next;
      release_cnt_q <= release_cnt;
    end
  end

  assign trk_free_ok = (free_cnt_next != {(CL2_TRACKER_W + 1) {1'b0}}) || |release_vec;

  // ENTRY STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resv_q <= {CL2_TRACKERS{1'b0}};
      act_q  <= {CL2_TRACKERS{1'b0}};
    end else begin
      resv_q <= resv_q & ~release_vec;
      act_q  <= act_q & ~release_vec;
      if (pipe_p0_alloc_trk) begin
        resv_q[pipe_p0_alloc_trk_idx] <= 1'b1;
      end
      if (pipe_p4_trk_act) begin
        act_q[pipe_p4_trk_idx] <= 1'b1;
      end
      if (mshr_fwd_go) begin
        act_q[mshr_fwd_tracker] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (pipe_p4_trk_act) begin
      line_q[pipe_p4_trk_idx] <= pipe_p4_line;
      core_q[pipe_p4_trk_idx] <= pipe_p4_trk_core;
    end
    if (mshr_fwd_go) begin
      line_q[mshr_fwd_tracker] <= mshr_fwd_line;
      core_q[mshr_fwd_tracker] <= mshr_fwd_core;
    end
  end

  // SNOOP HOLD
  always @(*) begin
    trk_block = {CL2_NCORE{1'b0}};
    for (i = 0; i < CL2_TRACKERS; i = i + 1) begin
      if (act_q[i] && (line_q[i] == snp_query_line)) begin
        trk_block[core_q[i]] = 1'b1;
      end
    end
  end

  assign trk_reserved = resv_q;
  assign trk_active   = act_q;

endmodule
