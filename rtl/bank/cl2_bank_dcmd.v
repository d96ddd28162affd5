// Early read of the predicted way and the data array command for the P4 slot.
module cl2_bank_dcmd #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512
) (
    clk,
    rst_n,
    v_p2,
    req_p2,
    lbhit_p2,
    opcode_p2,
    io_write_p2,
    src_p2,
    line_p2,
    set_p2,
    trow_p2,
    mru_p2,
    v_p3,
    req_p3,
    send_p3,
    mayw_p3,
    mnt_p3,
    inst_p3,
    lbhit_p3,
    ferr_p3,
    nwr_p3,
    amo_refused_p3,
    set_p3,
    way_p3,
    hit_p3,
    hit_vec_p3,
    hit_way_p3,
    vvalid_p3,
    vway_p3,
    srp_write_p3,
    v_p4,
    req_p4,
    send_p4,
    rsp_early_ok,
    early_go_p2,
    lb_early_p2,
    cmd_read_p3,
    early_p4,
    early_way_p4,
    pipe_dcmd_valid,
    pipe_dcmd_write,
    pipe_dcmd_set,
    pipe_dcmd_way
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  /* verilator lint_off UNUSEDSIGNAL */  // the bank hash ignores bank bits above the bank count
  `include "cl2_defs.vh"
  `include "cl2_geom.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TAGE_W = CL2_TAG_W + 1;
  localparam integer TROW_W = CL2_WAYS * TAGE_W;

  // PORTS
  input wire clk;
  input wire rst_n;

  // OPERATION AT P2
  input wire v_p2;
  input wire req_p2;
  input wire lbhit_p2;
  input wire [CL2_REQ_OP_W-1:0] opcode_p2;
  input wire io_write_p2;
  input wire [CL2_SRC_W-1:0] src_p2;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CL2_LA_W-1:0] line_p2;  // only the tag is compared
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CL2_SET_W-1:0] set_p2;
  input wire [TROW_W-1:0] trow_p2;
  input wire [CL2_WAY_W-1:0] mru_p2;

  // OPERATION AT P3
  input wire v_p3;
  input wire req_p3;
  input wire send_p3;
  input wire mayw_p3;  // an install or SRSP message that may write the array
  input wire mnt_p3;
  input wire inst_p3;
  input wire lbhit_p3;
  input wire ferr_p3;
  input wire nwr_p3;
  input wire amo_refused_p3;
  input wire [CL2_SET_W-1:0] set_p3;
  input wire [CL2_WAY_W-1:0] way_p3;
  input wire hit_p3;
  input wire [CL2_WAYS-1:0] hit_vec_p3;
  input wire [CL2_WAY_W-1:0] hit_way_p3;
  input wire vvalid_p3;
  input wire [CL2_WAY_W-1:0] vway_p3;
  input wire srp_write_p3;

  // OPERATION AT P4
  input wire v_p4;
  input wire req_p4;
  input wire send_p4;

  // RESPONSE DATA PORT SCHEDULE
  input wire rsp_early_ok;
  output wire early_go_p2;
  output wire lb_early_p2;

  // READS FOR P4
  output wire cmd_read_p3;
  output reg early_p4;
  output reg [CL2_WAY_W-1:0] early_way_p4;

  // DATA ARRAY COMMAND, A CYCLE AHEAD OF THE ACCESS
  output wire pipe_dcmd_valid;
  output wire pipe_dcmd_write;
  output wire [CL2_SET_W-1:0] pipe_dcmd_set;
  output wire [CL2_WAY_W-1:0] pipe_dcmd_way;

  // P2 EARLY READ OF THE PREDICTED WAY
  // The predicted way is read at P3 when its tag matches in the P2 row, the
  // operation at P3 leaves the array idle and the response port is free
  // five and six cycles on. The request at P4 may still reserve the port for
  // those cycles, so it holds the early read back. That also keeps the read
  // register unchanged until a snooping hit at P4 has written its line into
  // line buffer B.
  wire [TAGE_W-1:0] pred_ent_p2 = trow_p2[mru_p2*TAGE_W+:TAGE_W];
  wire pred_match_p2 = pred_ent_p2[CL2_TAG_W] && (pred_ent_p2[CL2_TAG_W-1:0] == cl2_tag_of(
      line_p2
  ));
  wire early_want_p2 = v_p2 && req_p2 && !lbhit_p2 && (opcode_p2 != CL2_REQ_AMO) && !io_write_p2 &&
      (src_p2 != CL2_SRC_PF) && pred_match_p2 &&
      !(v_p3 && (mayw_p3 || req_p3 || send_p3 || mnt_p3)) && !(v_p4 && (req_p4 || send_p4)) &&
      rsp_early_ok;
  reg early_p3;
  reg [CL2_WAY_W-1:0] pred_p3;

  // P3 DATA ARRAY COMMAND FOR THE P4 SLOT
  // Reads are issued for every request that may need the line: the hit way
  // unless the early read already has it, or the victim way of a miss. P4
  // uses the result or lets it go. Writes are exact.
  wire early_hit_p3 = early_p3 && hit_vec_p3[pred_p3];
  assign cmd_read_p3 = (v_p3 && req_p3 && !amo_refused_p3 &&
      (hit_p3 ? !early_hit_p3 && !lbhit_p3 : vvalid_p3)) || (mnt_p3 && hit_p3);
  wire cmd_write_p3 = (v_p3 && inst_p3 && !ferr_p3 && !nwr_p3) || srp_write_p3;
  wire cmd_p3 = cmd_read_p3 || cmd_write_p3;
  assign early_go_p2 = early_want_p2 && !cmd_p3;

  // An early read is only wanted when the operation at P3 can use no slot,
  // so the row is chosen from registered flags.
  wire cmd_row_p3 = v_p3 && (req_p3 || mayw_p3 || mnt_p3);

  // A line-buffer hit needs no array slot, so it takes the early response
  // timing whenever the response port is free, and answers a cycle sooner.
  assign lb_early_p2 = v_p2 && lbhit_p2 && !(v_p3 && (req_p3 || send_p3)) &&
      !(v_p4 && (req_p4 || send_p4)) && rsp_early_ok;

  // Equal to cmd_p3 || early_go_p2, with the victim check one gate from the
  // output.
  assign pipe_dcmd_valid = cmd_p3 || early_want_p2;
  assign pipe_dcmd_write = cmd_write_p3;
  assign pipe_dcmd_set = cmd_row_p3 ? set_p3 : set_p2;
  assign pipe_dcmd_way = !cmd_row_p3 ? mru_p2 : inst_p3 ? way_p3 : hit_p3 ? hit_way_p3 : vway_p3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_p3 <= 1'b0;
      early_p4 <= 1'b0;
    end else begin
      early_p3 <= early_go_p2 || lb_early_p2;
      early_p4 <= early_p3;
    end
  end

  always @(posedge clk) begin
    pred_p3      <= mru_p2;
    early_way_p4 <= pred_p3;
  end

endmodule
