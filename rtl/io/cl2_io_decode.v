// Address phase decode of an I/O burst: error check, wrap mask and line count.
module cl2_io_decode (
    axi_addr,
    axi_len,
    axi_size,
    axi_burst,
    burst_err,
    burst_size,
    burst_mask,
    burst_lines
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, each unit uses a few
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer OFFSET_W = 12;  // byte offset in a 4 KB page
  localparam integer SPAN_W = 14;  // up to 256 beats of 32 bytes
  localparam integer LINES_W = 6;
  localparam integer AXI_LEN_W = 8;
  localparam integer AXI_SIZE_W = 3;
  localparam integer AXI_BURST_W = 2;
  localparam integer LANE_W = 5;
  localparam [AXI_SIZE_W-1:0] SIZE_MAX = 3'd5;  // 32-byte beats
  localparam [SPAN_W-1:0] PAGE_BYTES = 14'd4096;
  localparam [SPAN_W-1:0] LINE_BYTES = 14'd64;

  input wire [OFFSET_W-1:0] axi_addr;
  input wire [AXI_LEN_W-1:0] axi_len;
  input wire [AXI_SIZE_W-1:0] axi_size;
  input wire [AXI_BURST_W-1:0] axi_burst;
  output reg burst_err;  // FIXED or illegal, answered without access
  output wire [AXI_SIZE_W-1:0] burst_size;  // clamped to the bus width
  output reg [OFFSET_W-1:0] burst_mask;  // address bits that advance
  output reg [LINES_W-1:0] burst_lines;  // line operations minus one

  reg [LANE_W-1:0] size_mask;
  reg [SPAN_W-1:0] span;  // bytes from the aligned start to the last byte
  reg [OFFSET_W-1:0] aligned;
  reg [SPAN_W-1:0] last_byte;
  reg wrap_len_ok;
  reg wrap_align_ok;

  assign burst_size = (axi_size > SIZE_MAX) ? SIZE_MAX : axi_size;

  always @(*) begin
    size_mask = ~({LANE_W{1'b1}} << burst_size);

    // (len + 1) << size, minus one, needs no adder
    span = ({{(SPAN_W - AXI_LEN_W) {1'b0}}, axi_len} << burst_size)
        | {{(SPAN_W - LANE_W) {1'b0}}, size_mask};
    aligned = axi_addr & ~{{(OFFSET_W - LANE_W) {1'b0}}, size_mask};
    last_byte = {{(SPAN_W - OFFSET_W) {1'b0}}, aligned} + span;

    wrap_len_ok = (axi_len == 8'd1) || (axi_len == 8'd3) || (axi_len == 8'd7) || (axi_len == 8'd15);
    wrap_align_ok = (axi_addr[LANE_W-1:0] & size_mask) == {LANE_W{1'b0}};

    // ERRORS
    case (axi_burst)
      CL2_AXI_INCR: burst_err = axi_size > SIZE_MAX || last_byte >= PAGE_BYTES;
      CL2_AXI_WRAP: burst_err = axi_size > SIZE_MAX || !wrap_len_ok || !wrap_align_ok;
      default: burst_err = 1'b1;
    endcase

    // LINES
    // A wrap over more than one line comes back to its first line when it
    // starts inside that line, so that line takes a second operation.
    if (axi_burst == CL2_AXI_WRAP) begin
      burst_mask = span[OFFSET_W-1:0];
      if (span < LINE_BYTES) begin
        burst_lines = {LINES_W{1'b0}};
      end else begin
        burst_lines = span[OFFSET_W-1:CL2_OFFSET_W]
            + {{(LINES_W - 1) {1'b0}}, axi_addr[CL2_OFFSET_W-1:0] != {CL2_OFFSET_W{1'b0}}};
      end
    end else begin
      burst_mask  = {OFFSET_W{1'b1}};
      burst_lines = last_byte[OFFSET_W-1:CL2_OFFSET_W] - axi_addr[OFFSET_W-1:CL2_OFFSET_W];
    end
  end

endmodule
