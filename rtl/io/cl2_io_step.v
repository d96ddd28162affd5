// Byte offset of the next beat of an INCR or WRAP burst inside its 4 KB page.
module cl2_io_step (
    beat_addr,
    beat_size,
    beat_mask,
    next_addr
);

  localparam integer OFFSET_W = 12;
  localparam integer AXI_SIZE_W = 3;
  localparam integer LANE_W = 5;

  input wire [OFFSET_W-1:0] beat_addr;
  input wire [AXI_SIZE_W-1:0] beat_size;  // at most 5
  input wire [OFFSET_W-1:0] beat_mask;  // bits that advance, the rest wrap
  output wire [OFFSET_W-1:0] next_addr;

  wire [OFFSET_W-1:0] size_mask = {{(OFFSET_W - LANE_W) {1'b0}}, ~({LANE_W{1'b1}} << beat_size)};
  wire [OFFSET_W-1:0] aligned = beat_addr & ~size_mask;
  wire [OFFSET_W-1:0] sum = aligned + size_mask + 1'b1;

  assign next_addr = (aligned & ~beat_mask) | (sum & beat_mask);

endmodule
