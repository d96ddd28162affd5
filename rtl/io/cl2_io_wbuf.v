// Line data and strobes of the I/O write slots of one bank, read by that bank's write head.
module cl2_io_wbuf #(
    parameter integer SLOTS = 4
) (
    clk,
    write_valid,
    write_slot,
    write_half,
    write_data,
    close_valid,
    close_slot,
    close_strb,
    load_valid,
    load_slot,
    head_slot,
    read_full,
    read_data,
    read_strb
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, each unit uses a few
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOT_W = $clog2(SLOTS);

  input wire clk;

  // WORD WRITE
  input wire write_valid;
  input wire [SLOT_W-1:0] write_slot;
  input wire write_half;  // line half of the word
  input wire [CL2_BEAT_W-1:0] write_data;

  // LINE CLOSE
  input wire close_valid;
  input wire [SLOT_W-1:0] close_slot;
  input wire [CL2_STRB_W-1:0] close_strb;  // every strobe of the line

  // HEAD LOAD AND READ
  input wire load_valid;  // a write slot becomes the head
  input wire [SLOT_W-1:0] load_slot;
  input wire [SLOT_W-1:0] head_slot;
  output reg read_full;
  output wire [CL2_LINE_W-1:0] read_data;
  output reg [CL2_STRB_W-1:0] read_strb;

  reg [SLOTS*CL2_STRB_W-1:0] line_strb;
  reg [SLOTS-1:0] line_full;

  genvar gh;

  // LINE DATA
  // One array per half, row = slot, so the head reads its whole line at once.
  // The line is read when its slot is loaded into the head. Its data is in
  // the read registers two cycles later, which is the first cycle the
  // registered grant can take the head, and stays there until the next load.
  generate
    for (gh = 0; gh < 2; gh = gh + 1) begin : g_half
      wire half_write = write_valid && (gh == 1 ? write_half : !write_half);

      cl2_ram_1r1w #(
          .DEPTH(SLOTS),
          .WIDTH(CL2_BEAT_W)
      ) u_data (
          .clk  (clk),
          .re   (load_valid),
          .raddr(load_slot),
          .rdata(read_data[gh*CL2_BEAT_W+:CL2_BEAT_W]),
          .we   (half_write),
          .waddr(write_slot),
          .wdata(write_data)
      );
    end
  endgenerate

  // LINE STROBES
  always @(posedge clk) begin : strb_write
    integer s;

    for (s = 0; s < SLOTS; s = s + 1) begin
      if (close_valid && close_slot == s[SLOT_W-1:0]) begin
        line_strb[s*CL2_STRB_W+:CL2_STRB_W] <= close_strb;
        line_full[s] <= close_strb == {CL2_STRB_W{1'b1}};
      end
    end
  end

  always @(*) begin : strb_read
    integer s;
    reg hit;

    read_full = 1'b0;
    read_strb = {CL2_STRB_W{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      hit = head_slot == s[SLOT_W-1:0];
      read_full = read_full | (line_full[s] & hit);
      read_strb = read_strb | (line_strb[s*CL2_STRB_W+:CL2_STRB_W] & {CL2_STRB_W{hit}});
    end
  end

endmodule
