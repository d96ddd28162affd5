// Fill and snoop-response forwarding from the MSHR file to the response port.
module cl2_mshr_fwd #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512,
    parameter integer MSHRS = 32
) (
    clk,
    rst_n,
    src_flat,
    txn_flat,
    trk_flat,
    crit_vec,
    line_flat,
    opcode_flat,
    fill_ready,
    sfwd_hold,
    axm_r_valid,
    axm_r_mshr,
    axm_r_bit,
    axm_r_half,
    axm_r_last,
    axm_r_err,
    axm_r_data,
    rsp_fwd_ok,
    rsp_sfwd_ok,
    arb_fwd_ok_vec,
    arb_fwd_own_vec,
    arb_fwd_other_vec,
    xbar_req_valid,
    xbar_req_src,
    pipe_p3_sfwd,
    pipe_p3_sfwd_idx,
    pipe_p4_sfwd,
    pipe_p4_sfwd_idx,
    pipe_p4_sfwd_opcode,
    pipe_p4_sfwd_data,
    fwd_armed,
    fwd_mshr,
    fwd_fill_sent,
    mshr_fwd_query_dest,
    mshr_fwd_resv,
    mshr_fwd_cancel,
    mshr_fwd_go,
    mshr_fwd_port_go,
    mshr_fwd_data0,
    mshr_fwd_data1,
    mshr_fwd_dest,
    mshr_fwd_txn,
    mshr_fwd_tracker,
    mshr_fwd_crit,
    mshr_fwd_line,
    mshr_fwd_opcode,
    mshr_sfwd_opcode,
    mshr_sfwd_ok,
    mshr_sfwd_resv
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

  // ENTRY PAYLOAD
  input wire [MSHRS*CL2_SRC_W-1:0] src_flat;
  input wire [MSHRS*CL2_TXN_W-1:0] txn_flat;
  input wire [MSHRS*CL2_TRACKER_W-1:0] trk_flat;
  input wire [MSHRS-1:0] crit_vec;
  input wire [MSHRS*CL2_LA_W-1:0] line_flat;
  input wire [MSHRS*CL2_REQ_OP_W-1:0] opcode_flat;
  input wire [MSHRS-1:0] fill_ready;  // the entry may forward its critical beat
  input wire [MSHRS-1:0] sfwd_hold;  // a reader waits behind the entry

  // FILL BEATS
  input wire axm_r_valid;
  input wire [CL2_MSHR_W-1:0] axm_r_mshr;
  input wire [MSHRS-1:0] axm_r_bit;  // the same index, one-hot
  input wire axm_r_half;
  input wire axm_r_last;
  input wire axm_r_err;
  input wire [CL2_BEAT_W-1:0] axm_r_data;

  // SLOT QUERY
  input wire rsp_fwd_ok;
  input wire rsp_sfwd_ok;
  input wire [MSHRS-1:0] arb_fwd_ok_vec;  // the entry's destination has a slot
  input wire [MSHRS-1:0] arb_fwd_own_vec;
  input wire [MSHRS-1:0] arb_fwd_other_vec;
  input wire xbar_req_valid;
  input wire [CL2_SRC_W-1:0] xbar_req_src;

  // SNOOP RESPONSE AT P3 AND P4
  input wire pipe_p3_sfwd;
  input wire [CL2_MSHR_W-1:0] pipe_p3_sfwd_idx;
  input wire pipe_p4_sfwd;
  input wire [CL2_MSHR_W-1:0] pipe_p4_sfwd_idx;
  input wire [CL2_RSP_OP_W-1:0] pipe_p4_sfwd_opcode;
  input wire [CL2_LINE_W-1:0] pipe_p4_sfwd_data;

  // STATE FOR THE ENTRIES
  output wire fwd_armed;
  output wire [CL2_MSHR_W-1:0] fwd_mshr;
  output wire fwd_fill_sent;  // a forwarded fill went out this cycle

  // FORWARD PATH
  output wire [CL2_SRC_W-1:0] mshr_fwd_query_dest;
  output wire mshr_fwd_resv;
  output wire mshr_fwd_cancel;
  output wire mshr_fwd_go;
  output wire mshr_fwd_port_go;  // mshr_fwd_go for the port valid only
  output wire [CL2_BEAT_W-1:0] mshr_fwd_data0;
  output wire [CL2_BEAT_W-1:0] mshr_fwd_data1;
  output wire [CL2_SRC_W-1:0] mshr_fwd_dest;
  output wire [CL2_TXN_W-1:0] mshr_fwd_txn;
  output wire [CL2_TRACKER_W-1:0] mshr_fwd_tracker;
  output wire mshr_fwd_crit;
  output wire [CL2_LA_W-1:0] mshr_fwd_line;
  output wire [CL2_RSP_OP_W-1:0] mshr_fwd_opcode;
  output wire [CL2_REQ_OP_W-1:0] mshr_sfwd_opcode;
  output wire mshr_sfwd_ok;
  output wire mshr_sfwd_resv;

  // ARMING
  // A fill is armed on its first beat and goes with the second. A snoop
  // response reserves at its P3, is loaded with the whole line at its P4
  // and goes in the next cycle. A fill that could arm takes the slot query,
  // so a snoop response in that cycle completes through its MSHR instead.
  reg fwd_q;
  reg fwd_snoop_q;
  reg fwd_fill_q;  // fwd_q && !fwd_snoop_q
  reg [CL2_MSHR_W-1:0] fwd_mshr_q;
  reg [CL2_BEAT_W-1:0] fwd_data0_q;
  reg [CL2_BEAT_W-1:0] fwd_data1_q;
  reg [CL2_SRC_W-1:0] fwd_dest_q;
  reg [CL2_TXN_W-1:0] fwd_txn_q;
  reg [CL2_TRACKER_W-1:0] fwd_trk_q;
  reg fwd_crit_q;
  reg [CL2_LA_W-1:0] fwd_line_q;
  reg [CL2_RSP_OP_W-1:0] fwd_opcode_q;

  // ENTRY SELECTS
  // Every table read is an AND-OR over the entries with a one-hot select,
  // which keeps the R beat a few gates from the slot query and the forward
  // registers.
  reg [MSHRS-1:0] p3_bit;
  reg [MSHRS-1:0] p4_bit;
  wire [MSHRS-1:0] half_ok = axm_r_half ? crit_vec : ~crit_vec;
  wire [MSHRS-1:0] fill_sel = axm_r_bit & fill_ready & half_ok;
  wire [MSHRS-1:0] arm_bit = pipe_p4_sfwd ? p4_bit : axm_r_bit;
  reg [CL2_SRC_W-1:0] fill_src;
  reg [CL2_SRC_W-1:0] sfwd_src;
  reg [CL2_SRC_W-1:0] arm_src;
  reg [CL2_TXN_W-1:0] arm_txn;
  reg [CL2_TRACKER_W-1:0] arm_trk;
  reg arm_crit;
  reg [CL2_LA_W-1:0] arm_line;
  integer m;

  always @(*) begin
    for (m = 0; m < MSHRS; m = m + 1) begin
      p3_bit[m] = (pipe_p3_sfwd_idx == m[CL2_MSHR_W-1:0]);
      p4_bit[m] = (pipe_p4_sfwd_idx == m[CL2_MSHR_W-1:0]);
    end
    fill_src = {CL2_SRC_W{1'b0}};
    sfwd_src = {CL2_SRC_W{1'b0}};
    arm_src  = {CL2_SRC_W{1'b0}};
    arm_txn  = {CL2_TXN_W{1'b0}};
    arm_trk  = {CL2_TRACKER_W{1'b0}};
    arm_crit = 1'b0;
    arm_line = {CL2_LA_W{1'b0}};
    for (m = 0; m < MSHRS; m = m + 1) begin
      fill_src = fill_src | ({CL2_SRC_W{fill_sel[m]}} & src_flat[m*CL2_SRC_W+:CL2_SRC_W]);
      sfwd_src = sfwd_src | ({CL2_SRC_W{p3_bit[m]}} & src_flat[m*CL2_SRC_W+:CL2_SRC_W]);
      arm_src  = arm_src | ({CL2_SRC_W{arm_bit[m]}} & src_flat[m*CL2_SRC_W+:CL2_SRC_W]);
      arm_txn  = arm_txn | ({CL2_TXN_W{arm_bit[m]}} & txn_flat[m*CL2_TXN_W+:CL2_TXN_W]);
      arm_trk  = arm_trk | ({CL2_TRACKER_W{arm_bit[m]}} & trk_flat[m*CL2_TRACKER_W+:CL2_TRACKER_W]);
      arm_crit = arm_crit | (arm_bit[m] & crit_vec[m]);
      arm_line = arm_line | ({CL2_LA_W{arm_bit[m]}} & line_flat[m*CL2_LA_W+:CL2_LA_W]);
    end
  end

  wire fill_cand = axm_r_valid && !axm_r_err && !axm_r_last && !fwd_q &&
      (fill_sel != {MSHRS{1'b0}});
  // The crossbar grant comes late, so it only picks among the three answers.
  wire fill_ok_idle = (fill_sel & arb_fwd_ok_vec) != {MSHRS{1'b0}};
  wire fill_ok_own = (fill_sel & arb_fwd_own_vec) != {MSHRS{1'b0}};
  wire fill_ok_other = (fill_sel & arb_fwd_other_vec) != {MSHRS{1'b0}};
  wire sfwd_ok_idle = (p3_bit & arb_fwd_ok_vec) != {MSHRS{1'b0}};
  wire sfwd_ok_own = (p3_bit & arb_fwd_own_vec) != {MSHRS{1'b0}};
  wire sfwd_ok_other = (p3_bit & arb_fwd_other_vec) != {MSHRS{1'b0}};
  wire fill_slot_ok = !xbar_req_valid ? fill_ok_idle :
      (xbar_req_src == fill_src) ? fill_ok_own : fill_ok_other;
  wire sfwd_slot_ok = !xbar_req_valid ? sfwd_ok_idle :
      (xbar_req_src == sfwd_src) ? sfwd_ok_own : sfwd_ok_other;
  wire fwd_arm = fill_cand && rsp_fwd_ok && fill_slot_ok;
  // A ReadShared with another reader behind it takes no snoop forward. It
  // replays from line buffer B instead, so its grant is decided at P4 with
  // the waiting reader counted.
  wire sfwd_held = (p3_bit & sfwd_hold) != {MSHRS{1'b0}};
  wire sfwd_ok = !fill_cand && !fwd_q && rsp_sfwd_ok && sfwd_slot_ok && !sfwd_held;
  wire fwd_go = fwd_q && (fwd_snoop_q || (axm_r_valid && (axm_r_mshr == fwd_mshr_q) && !axm_r_err));
  wire [CL2_MSHR_W-1:0] arm_mshr = pipe_p4_sfwd ? pipe_p4_sfwd_idx : axm_r_mshr;
  wire sfwd_crit = crit_vec[pipe_p4_sfwd_idx];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_q       <= 1'b0;
      fwd_snoop_q <= 1'b0;
      fwd_fill_q  <= 1'b0;
    end else begin
      fwd_q       <= fwd_arm || pipe_p4_sfwd;
      fwd_snoop_q <= pipe_p4_sfwd;
      fwd_fill_q  <= fwd_arm && !pipe_p4_sfwd;
    end
  end

  // FORWARD REGISTERS
  // Loaded in every cycle without an armed forward and only read while one
  // is armed, so the late arm decision drives one flop instead of the
  // payload enables.
  always @(posedge clk) begin
    if (!fwd_q) begin
      fwd_mshr_q <= arm_mshr;
      fwd_dest_q <= arm_src;
      fwd_txn_q  <= arm_txn;
      fwd_trk_q  <= arm_trk;
      fwd_crit_q <= arm_crit;
      fwd_line_q <= arm_line;
      if (pipe_p4_sfwd) begin
        fwd_data0_q  <= sfwd_crit ? pipe_p4_sfwd_data[CL2_LINE_W-1:CL2_BEAT_W] :
            pipe_p4_sfwd_data[CL2_BEAT_W-1:0];
        fwd_data1_q  <= sfwd_crit ? pipe_p4_sfwd_data[CL2_BEAT_W-1:0] :
            pipe_p4_sfwd_data[CL2_LINE_W-1:CL2_BEAT_W];
        fwd_opcode_q <= pipe_p4_sfwd_opcode;
      end else begin
        fwd_data0_q  <= axm_r_data;
        fwd_opcode_q <= CL2_RSP_DATA_UNIQUE;
      end
    end
  end

  // OUTPUTS
  assign fwd_armed = fwd_q;
  assign fwd_mshr = fwd_mshr_q;
  assign fwd_fill_sent = fwd_go && !fwd_snoop_q;

  assign mshr_fwd_resv = fwd_arm;
  assign mshr_sfwd_resv = pipe_p3_sfwd;
  assign mshr_fwd_query_dest = fill_cand ? fill_src : sfwd_src;
  assign mshr_fwd_cancel = fwd_q && !fwd_go;
  assign mshr_fwd_go = fwd_go;

  // The port valid has its own copy of fwd_go, built from a separate armed
  // flop, so the R beat does not wait behind the fanout of fwd_go on its
  // way to the output.
  assign mshr_fwd_port_go = (fwd_q && fwd_snoop_q) ||
      (fwd_fill_q && axm_r_valid && !axm_r_err && (axm_r_mshr == fwd_mshr_q));
  assign mshr_fwd_data0 = fwd_data0_q;
  assign mshr_fwd_data1 = fwd_snoop_q ? fwd_data1_q : axm_r_data;
  assign mshr_fwd_dest = fwd_dest_q;
  assign mshr_fwd_txn = fwd_txn_q;
  assign mshr_fwd_tracker = fwd_trk_q;
  assign mshr_fwd_crit = fwd_crit_q;
  assign mshr_fwd_line = fwd_line_q;
  assign mshr_fwd_opcode = fwd_opcode_q;
  assign mshr_sfwd_ok = sfwd_ok;
  assign mshr_sfwd_opcode = opcode_flat[pipe_p3_sfwd_idx*CL2_REQ_OP_W+:CL2_REQ_OP_W];

endmodule
