// Holds on the lines and sets that wait for a directory repair.
module cl2_pipe_repair #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512
) (
    clk,
    rsp_watch_v,
    rsp_watch_line_flat,
    fix_pend_v,
    fix_line_flat,
    v_p0,
    fix_p0,
    line_p0,
    v_p1,
    fix_p1,
    line_p1,
    v_p2,
    fix_p2,
    line_p2,
    cmp_line_p3,
    set_p3,
    set_eq_p3,
    line_p4,
    watch_p4,
    hold_set_p3,
    hold_line_p4,
    hold_set_p4
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  /* verilator lint_off UNUSEDSIGNAL */  // the bank hash ignores bank bits above the bank count
  `include "cl2_defs.vh"
  `include "cl2_geom.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  // PORTS
  input wire clk;

  // GRANTS AND REPAIRS IN FLIGHT
  input wire [3:0] rsp_watch_v;
  input wire [4*CL2_LA_W-1:0] rsp_watch_line_flat;
  input wire [3:0] fix_pend_v;
  input wire [4*CL2_LA_W-1:0] fix_line_flat;
  input wire v_p0;
  input wire fix_p0;
  input wire [CL2_LA_W-1:0] line_p0;
  input wire v_p1;
  input wire fix_p1;
  input wire [CL2_LA_W-1:0] line_p1;
  input wire v_p2;
  input wire fix_p2;
  input wire [CL2_LA_W-1:0] line_p2;

  // OPERATION AT P3 AND P4
  input wire [CL2_LA_W-1:0] cmp_line_p3;
  input wire [CL2_SET_W-1:0] set_p3;
  input wire set_eq_p3;
  input wire [CL2_LA_W-1:0] line_p4;
  input wire watch_p4;  // a grant at P4 that the response unit watches

  // HOLDS
  output reg hold_set_p3;
  output reg hold_line_p4;
  output reg hold_set_p4;

  // A grant read from the array records its requester at P4, and an
  // uncorrectable word found at the first beat takes the requester out
  // again in a repair pass. Until that pass is over, a request on the line,
  // or a miss in its set that may evict it, replays. Otherwise it could
  // snoop a core that installed nothing.
  reg hold_line_p3;
  wire [4*CL2_SET_W-1:0] watch_set_flat;
  wire [4*CL2_SET_W-1:0] fix_set_flat;
  wire [CL2_SET_W-1:0] set_p0 = cl2_set_of(line_p0);
  wire [CL2_SET_W-1:0] set_p1 = cl2_set_of(line_p1);
  wire [CL2_SET_W-1:0] set_p2 = cl2_set_of(line_p2);
  integer h;

  // The sets are taken outside the process, so the set function is never
  // called under a condition.
  genvar gh;
  generate
    for (gh = 0; gh < 4; gh = gh + 1) begin : g_hold_set
      assign watch_set_flat[gh*CL2_SET_W+:CL2_SET_W] = cl2_set_of(
          rsp_watch_line_flat[gh*CL2_LA_W+:CL2_LA_W]
      );
      assign fix_set_flat[gh*CL2_SET_W+:CL2_SET_W] = cl2_set_of(
          fix_line_flat[gh*CL2_LA_W+:CL2_LA_W]
      );
    end
  endgenerate

  // MATCH AT P3
  // The grant at P4 itself is left out of the set hold that stops the AXI
  // read at P3, because any request at P4 in the set already stops it.
  always @(*) begin
    hold_line_p3 = 1'b0;
    hold_set_p3  = 1'b0;
    for (h = 0; h < 4; h = h + 1) begin
      if (rsp_watch_v[h]) begin
        hold_line_p3 = hold_line_p3 || (rsp_watch_line_flat[h*CL2_LA_W+:CL2_LA_W] == cmp_line_p3);
        hold_set_p3  = hold_set_p3 || (watch_set_flat[h*CL2_SET_W+:CL2_SET_W] == set_p3);
      end
      if (fix_pend_v[h]) begin
        hold_line_p3 = hold_line_p3 || (fix_line_flat[h*CL2_LA_W+:CL2_LA_W] == cmp_line_p3);
        hold_set_p3  = hold_set_p3 || (fix_set_flat[h*CL2_SET_W+:CL2_SET_W] == set_p3);
      end
    end
    if (v_p0 && fix_p0) begin
      hold_line_p3 = hold_line_p3 || (line_p0 == cmp_line_p3);
      hold_set_p3  = hold_set_p3 || (set_p0 == set_p3);
    end
    if (v_p1 && fix_p1) begin
      hold_line_p3 = hold_line_p3 || (line_p1 == cmp_line_p3);
      hold_set_p3  = hold_set_p3 || (set_p1 == set_p3);
    end
    if (v_p2 && fix_p2) begin
      hold_line_p3 = hold_line_p3 || (line_p2 == cmp_line_p3);
      hold_set_p3  = hold_set_p3 || (set_p2 == set_p3);
    end
  end

  // HOLD AT P4
  always @(posedge clk) begin
    hold_line_p4 <= hold_line_p3 || (watch_p4 && (line_p4 == cmp_line_p3));
    hold_set_p4  <= hold_set_p3 || (watch_p4 && set_eq_p3);
  end

endmodule
