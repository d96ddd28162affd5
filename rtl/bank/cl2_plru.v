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

  // VICTIM WALK
  reg     [15:0] free_ways;
  reg     [ 4:0] node;
  reg     [ 3:0] way;
  reg     [15:0] lower_mask;
  reg     [15:0] upper_mask;
  reg            go_upper;
  integer        level;
  integer        span;
  integer        base;
  integer        i;

  always @(*) begin
    free_ways   = plru_allowed & plru_invalid;
    node        = 5'd0;
    way         = 4'd0;
    span        = 16;
    base        = 0;
    lower_mask  = 16'd0;
    upper_mask  = 16'd0;
    go_upper    = 1'b0;
    plru_victim = 4'd0;
    if (|free_ways) begin
      for (i = 15; i >= 0; i = i - 1) begin
        if (free_ways[i]) begin
          plru_victim = i[3:0];
        end
      end
    end else begin
      node = 5'd0;
      way  = 4'd0;
      for (level = 0; level < 4; level = level + 1) begin
        span       = 16 >> level;
        base       = {28'd0, way};
        lower_mask = 16'd0;
        upper_mask = 16'd0;
        for (i = 0; i < 16; i = i + 1) begin
          if (i >= base && i < base + (span >> 1)) begin
            lower_mask[i] = 1'b1;
          end
          if (i >= base + (span >> 1) && i < base + span) begin
            upper_mask[i] = 1'b1;
          end
        end
        go_upper = (plru_bits[node[3:0]] && |(plru_allowed & upper_mask)) ||
            !(|(plru_allowed & lower_mask));
        if (go_upper) begin
          way  = way + (4'd8 >> level);
          node = 5'd2 * node + 5'd2;
        end else begin
          node = 5'd2 * node + 5'd1;
        end
      end
      plru_victim = way;
    end
  end

  assign plru_found = |plru_allowed;

  // TOUCH UPDATE
  reg [4:0] touch_node;

  always @(*) begin
    plru_updated = plru_bits;
    touch_node   = 5'd0;
    for (level = 0; level < 4; level = level + 1) begin
      plru_updated[touch_node[3:0]] = ~plru_touch_way[3-level];
      touch_node = 5'd2 * touch_node + (plru_touch_way[3-level] ? 5'd2 : 5'd1);
    end
  end

endmodule
