// Line data and strobes of the I/O write slots of one bank, read by that bank's write head.
module cl2_io_wbuf #(
    parameter integer SLOTS = 4
) (
    clk,
    write_valid,
    write_slot,
    write_half,
    write_strb,
    write_data,
    close_valid,
    close_slot,
    close_strb,
    read_slot,
    read_full,
    read_data,
    read_strb
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, each unit uses a few
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOT_W = $clog2(SLOTS);
  localparam integer LANES = CL2_BEAT_BYTES;

  input wire clk;

  // BYTE WRITE
  input wire write_valid;
  input wire [SLOT_W-1:0] write_slot;
  input wire write_half;  // line half of the beat
  input wire [LANES-1:0] write_strb;
  input wire [CL2_BEAT_W-1:0] write_data;

  // LINE CLOSE
  input wire close_valid;
  input wire [SLOT_W-1:0] close_slot;
  input wire [CL2_STRB_W-1:0] close_strb;  // every strobe of the line

  // READ
  input wire [SLOT_W-1:0] read_slot;
  output reg read_full;
  output reg [CL2_LINE_W-1:0] read_data;
  output reg [CL2_STRB_W-1:0] read_strb;

  reg [SLOTS*CL2_LINE_W-1:0] line_data;
  reg [SLOTS*CL2_STRB_W-1:0] line_strb;
  reg [SLOTS-1:0] line_full;
  reg [SLOTS*CL2_STRB_W-1:0] byte_write;  // [slot*64+byte]

  // BYTE ENABLES
  always @(*) begin : byte_decode
    integer s;
    integer h;
    integer i;

    for (s = 0; s < SLOTS; s = s + 1) begin
      for (h = 0; h < 2; h = h + 1) begin
        for (i = 0; i < LANES; i = i + 1) begin
          byte_write[s*CL2_STRB_W+h*LANES+i] = write_valid && write_slot == s[SLOT_W-1:0]
              && write_half == h[0] && write_strb[i];
        end
      end
    end
  end

  // LINE DATA
  // Kept in flops with a write enable per byte. The head reads its line in
  // the cycle it is presented, which a registered RAM read cannot meet.
  always @(posedge clk) begin : data_write
    integer n;
    integer i;

    for (n = 0; n < 2 * SLOTS; n = n + 1) begin
      for (i = 0; i < LANES; i = i + 1) begin
        if (byte_write[n*LANES+i]) begin
          line_data[(n*LANES+i)*8+:8] <= write_data[i*8+:8];
        end
      end
    end
  end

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

  // READ PORT
  always @(*) begin : read_mux
    integer s;
    reg hit;

    read_full = 1'b0;
    read_data = {CL2_LINE_W{1'b0}};
    read_strb = {CL2_STRB_W{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      hit = read_slot == s[SLOT_W-1:0];
      read_full = read_full | (line_full[s] & hit);
      read_data = read_data | (line_data[s*CL2_LINE_W+:CL2_LINE_W] & {CL2_LINE_W{hit}});
      read_strb = read_strb | (line_strb[s*CL2_STRB_W+:CL2_STRB_W] & {CL2_STRB_W{hit}});
    end
  end

endmodule
