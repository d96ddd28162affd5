// Flop-based FIFO with valid/ready handshakes on both sides.
module cl2_fifo #(
    parameter integer DEPTH   = 2,
    parameter integer WIDTH   = 8,
    parameter integer COUNT_W = $clog2(DEPTH + 1)  // derived, leave at default
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               in_valid,
    output wire               in_ready,
    input  wire [  WIDTH-1:0] in_data,
    output wire               out_valid,
    input  wire               out_ready,
    output wire [  WIDTH-1:0] out_data,
    output wire [COUNT_W-1:0] count
);

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LAST_ENTRY = DEPTH - 1;
  localparam [PTR_W-1:0] LAST_PTR = LAST_ENTRY[PTR_W-1:0];
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH[COUNT_W-1:0];

  // HANDSHAKES
  // in_ready depends on the count alone, to keep out_ready off the input
  // path. A full FIFO therefore takes no push in the cycle it pops.
  reg  [  PTR_W-1:0] wr_ptr;
  reg  [  PTR_W-1:0] rd_ptr;
  reg  [COUNT_W-1:0] count_q;
  wire               push = in_valid && in_ready;
  wire               pop = out_valid && out_ready;

  assign in_ready  = (count_q != FULL_COUNT);
  assign out_valid = (count_q != {COUNT_W{1'b0}});
  assign count     = count_q;

  // POINTERS AND COUNT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr  <= {PTR_W{1'b0}};
      rd_ptr  <= {PTR_W{1'b0}};
      count_q <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr <= (wr_ptr == LAST_PTR) ? {PTR_W{1'b0}} : wr_ptr + 1'b1;
      end
      if (pop) begin
        rd_ptr <= (rd_ptr == LAST_PTR) ? {PTR_W{1'b0}} : rd_ptr + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // STORAGE
  reg [WIDTH-1:0] entry[0:DEPTH-1];

  always @(posedge clk) begin
    if (push) begin
      entry[wr_ptr] <= in_data;
    end
  end

  assign out_data = entry[rd_ptr];

endmodule
