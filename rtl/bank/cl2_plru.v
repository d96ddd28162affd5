// Tree pseudo-LRU victim choice and update for one set of sixteen ways.
module cl2_plru (
    input  wire [14:0] plru_bits,
    input  wire [15:0] plru_allowed,    // ways the walk may end on
    input  wire [15:0] plru_invalid,    // invalid ways, taken first
    input  wire [ 3:0] plru_touch_way,
    output reg  [ 3:0] plru_victim,
    output wire        plru_found,
    output reg  [14:0] plru_updated
);

  // Node n has children 2n+1 (ways below) and 2n+2 (ways above). A node bit
  // of one points the walk to the upper half.

  // NODE DECISIONS
  // Every node decides from the allowed ways of its own two subtrees, so all
  // fifteen decisions are taken in parallel and the walk is a mux chain.
  wire [14:0] go_upper;

  genvar n;
  generate
    for (n = 0; n < 15; n = n + 1) begin : g_node
      localparam integer LEVEL = (n < 1) ? 0 : (n < 3) ? 1 : (n < 7) ? 2 : 3;
      localparam integer HALF = 8 >> LEVEL;
      localparam integer BASE = (n + 1 - (1 << LEVEL)) * 2 * HALF;
      wire lower_any = |plru_allowed[BASE+:HALF];
      wire upper_any = |plru_allowed[BASE+HALF+:HALF];
      assign go_upper[n] = (plru_bits[n] && upper_any) || !lower_any;
    end
  endgenerate

  // VICTIM WALK
  // Each way bit is muxed from the decisions of its own level by the levels
  // above, so the four levels settle in parallel rather than in turn.
  wire [3:0] walk_way;
  wire [3:0] low_bit_of_quarter;  // way bit 0 for each value of way bits 3:2
  wire [1:0] low_bit_of_half;  // way bit 0 for each value of way bit 3
  wire [1:0] mid_bit_of_half;  // way bit 1 for each value of way bit 3

  genvar q;
  generate
    for (q = 0; q < 4; q = q + 1) begin : g_quarter
      assign low_bit_of_quarter[q] = go_upper[3+q] ? go_upper[8+2*q] : go_upper[7+2*q];
    end
    for (q = 0; q < 2; q = q + 1) begin : g_half
      assign low_bit_of_half[q] = go_upper[1+q] ? low_bit_of_quarter[2*q+1] :
          low_bit_of_quarter[2*q];
      assign mid_bit_of_half[q] = go_upper[1+q] ? go_upper[4+2*q] : go_upper[3+2*q];
    end
  endgenerate

  assign walk_way[3] = go_upper[0];
  assign walk_way[2] = go_upper[0] ? go_upper[2] : go_upper[1];
  assign walk_way[1] = go_upper[0] ? mid_bit_of_half[1] : mid_bit_of_half[0];
  assign walk_way[0] = go_upper[0] ? low_bit_of_half[1] : low_bit_of_half[0];

  // INVALID WAYS FIRST
  wire    [15:0] free_ways = plru_allowed & plru_invalid;
  reg     [ 3:0] free_way;
  integer        i;

  always @(*) begin
    free_way = 4'd0;
    for (i = 15; i >= 0; i = i - 1) begin
      if (free_ways[i]) begin
        free_way = i[3:0];
      end
    end
    plru_victim = (|free_ways) ? free_way : walk_way;
  end

  assign plru_found = |plru_allowed;

  // TOUCH UPDATE
  reg     [4:0] touch_node;
  integer       level;

  always @(*) begin
    plru_updated = plru_bits;
    touch_node   = 5'd0;
    for (level = 0; level < 4; level = level + 1) begin
      plru_updated[touch_node[3:0]] = ~plru_touch_way[3-level];
      touch_node = 5'd2 * touch_node + (plru_touch_way[3-level] ? 5'd2 : 5'd1);
    end
  end

endmodule
