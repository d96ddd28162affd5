// Request arbiter of one bank: oldest eligible head, one grant per source per rotation.
module cl2_req_arb #(
    parameter integer NSRC = 10,
    parameter integer FILL = 1    // the last source is served only when no other is eligible
) (
    clk,
    rst_n,
    req_valid,
    src_ok,
    req_open,
    src_older,
    grant
);

  localparam integer NROT = NSRC - FILL;  // sources in the rotation

  input wire clk;
  input wire rst_n;
  input wire [NSRC-1:0] req_valid;  // head valid per source
  input wire [NSRC-1:0] src_ok;  // registered eligibility from the bank
  input wire req_open;  // next cycle is a new-request slot
  /* verilator lint_off UNUSEDSIGNAL */  // the fill source has no age order
  input wire [NSRC*NSRC-1:0] src_older;  // [s*NSRC+t] head of s is older than head of t
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [NSRC-1:0] grant;

  reg [NROT-1:0] served;  // granted in the current rotation
  reg [NROT-1:0] pick;

  wire [NSRC-1:0] candidate;
  wire [NROT-1:0] rotating;
  wire [NROT-1:0] fresh;
  wire new_rotation;
  wire [NROT-1:0] pool;
  wire [NSRC-1:0] grant_next;
  wire [NROT-1:0] rotating_grant;


  // CANDIDATES
  // A source granted last cycle still shows its old head, because the
  // adapter removes the entry only at the end of P0, so it is masked.
  assign candidate    = req_valid & src_ok & ~grant;
  assign rotating     = candidate[NROT-1:0];
  assign fresh        = rotating & ~served;
  assign new_rotation = fresh == {NROT{1'b0}};
  assign pool         = new_rotation ? rotating : fresh;

  // OLDEST IN POOL
  always @(*) begin : oldest_pick
    integer s;
    integer t;

    for (s = 0; s < NROT; s = s + 1) begin
      pick[s] = pool[s];
      for (t = 0; t < NROT; t = t + 1) begin
        if (s != t && pool[t] && !src_older[s*NSRC+t]) begin
          pick[s] = 1'b0;
        end
      end
    end
  end

  // FILL SOURCE
  // Taken only in a slot that no rotating source can use, so it never
  // delays another source and leaves the rotation as it was.
  generate
    if (FILL > 0) begin : g_fill
      wire fill_pick = candidate[NSRC-1] && rotating == {NROT{1'b0}};

      assign grant_next = req_open ? {fill_pick, pick} : {NSRC{1'b0}};
    end else begin : g_no_fill
      assign grant_next = req_open ? pick : {NSRC{1'b0}};
    end
  endgenerate

  assign rotating_grant = grant_next[NROT-1:0];

  // GRANT AND ROTATION
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant  <= {NSRC{1'b0}};
      served <= {NROT{1'b0}};
    end else begin
      grant <= grant_next;

      // A cycle with no unserved source waiting ends the rotation, even
      // with no grant. Otherwise a source served before an idle spell
      // would still count as served when the next burst arrives.
      if (new_rotation) begin
        served <= rotating_grant;
      end else begin
        served <= served | rotating_grant;
      end
    end
  end

endmodule
