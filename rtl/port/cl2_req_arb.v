// Request arbiter of one bank: oldest eligible head, one grant per source per rotation.
module cl2_req_arb #(
    parameter integer NSRC = 10
) (
    clk,
    rst_n,
    req_valid,
    src_ok,
    req_open,
    src_older,
    grant
);

  input wire clk;
  input wire rst_n;
  input wire [NSRC-1:0] req_valid;  // head valid per source
  input wire [NSRC-1:0] src_ok;  // registered eligibility from the bank
  input wire req_open;  // next cycle is a new-request slot
  input wire [NSRC*NSRC-1:0] src_older;  // [s*NSRC+t] head of s is older than head of t
  output reg [NSRC-1:0] grant;

  reg [NSRC-1:0] served;  // granted in the current rotation
  reg [NSRC-1:0] pick;

  wire [NSRC-1:0] candidate;
  wire [NSRC-1:0] fresh;
  wire new_rotation;
  wire [NSRC-1:0] pool;
  wire [NSRC-1:0] grant_next;


  // CANDIDATES
  // A source granted last cycle still shows its old head, because the
  // adapter removes the entry only at the end of P0, so it is masked.
  assign candidate    = req_valid & src_ok & ~grant;
  assign fresh        = candidate & ~served;
  assign new_rotation = fresh == {NSRC{1'b0}};
  assign pool         = new_rotation ? candidate : fresh;

  // OLDEST IN POOL
  always @(*) begin : oldest_pick
    integer s;
    integer t;

    for (s = 0; s < NSRC; s = s + 1) begin
      pick[s] = pool[s];
      for (t = 0; t < NSRC; t = t + 1) begin
        if (s != t && pool[t] && !src_older[s*NSRC+t]) begin
          pick[s] = 1'b0;
        end
      end
    end
  end

  assign grant_next = req_open ? pick : {NSRC{1'b0}};

  // GRANT AND ROTATION
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant  <= {NSRC{1'b0}};
      served <= {NSRC{1'b0}};
    end else begin
      grant <= grant_next;
      if (grant_next != {NSRC{1'b0}}) begin
        served <= new_rotation ? grant_next : (served | grant_next);
      end
    end
  end

endmodule
