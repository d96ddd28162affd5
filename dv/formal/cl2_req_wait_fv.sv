module cl2_req_wait_fv #(
    parameter integer GAP_MAX  = 45,
    parameter integer PASS_MAX = 2,
    parameter integer WAIT_MAX = 138
) (
    input wire clk,

    // REQUEST HEADS, CORES 0 AND 1
    input wire [1:0] head_valid,
    input wire       head_older,  // core 0's head is older than core 1's
    input wire       track_go,

    // BANK ARBITER
    input wire       bank_req_open,
    input wire [9:0] bank_src_ok
);

  // RESET
  // Reset is asserted in the first cycle only.
  reg  started = 1'b0;
  wire rst_n = started;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // REQUEST SLOTS
  // The bank's request slots and eligibility are free, except that a slot
  // opens at least once in every GAP_MAX + 1 cycles while some source is
  // eligible. bank_arb.sby proves this of cl2_bank_arb.
  reg [6:0] gap_q;

  always @(posedge clk) begin
    if (!rst_n || bank_req_open || (bank_src_ok == 10'd0)) begin
      gap_q <= 7'd0;
    end else if (gap_q != 7'h7f) begin
      gap_q <= gap_q + 7'd1;
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (gap_q <= GAP_MAX);
    end
  end

  // REQUEST HEADS
  // A head stays in view until its grant, the adapter still shows it in the
  // P0 cycle, and the next head can appear one cycle after P0.
  reg [1:0] head_v_q;
  reg [1:0] head_new_q;
  wire [9:0] arb_grant;
  wire [1:0] head_load = arb_grant[1:0] | ~head_v_q;
  integer c;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_v_q   <= 2'd0;
      head_new_q <= 2'd0;
    end else begin
      for (c = 0; c < 2; c = c + 1) begin
        head_new_q[c] <= head_load[c] && head_valid[c];
        if (head_load[c]) begin
          head_v_q[c] <= head_valid[c];
        end
      end
    end
  end

  // REQUEST ARBITER
  // The crossbar's arbiter of the bank, with sources 2 to 9 idle.
  wire [99:0] src_older = {89'd0, !head_older, 8'd0, head_older, 1'b0};

  cl2_req_arb #(
      .NSRC(10),
      .FILL(1)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid({8'd0, head_v_q}),
      .src_ok   (bank_src_ok),
      .req_open (bank_req_open),
      .src_older(src_older),
      .grant    (arb_grant)
  );

  // WAIT FOR THE GRANT
  // One head of the chosen core is followed from the cycle it comes into
  // view for as long as its core stays eligible. It sees at most PASS_MAX
  // grants to the other core and reaches P0 at most WAIT_MAX cycles after
  // it came into view.
  reg        track_core_q;  // free start value, never changes
  reg        track_q;
  reg  [7:0] age_q;
  reg  [2:0] pass_q;
  reg  [2:0] opens_q;  // request slots since the head came into view

  wire       track_ok = bank_src_ok[track_core_q];
  wire       track_grant = arb_grant[track_core_q];
  wire       track_start = !track_q && track_go && head_new_q[track_core_q] && track_ok;

  always @(posedge clk) begin
    track_core_q <= track_core_q;
    if (!rst_n) begin
      track_q <= 1'b0;
    end else if (track_start) begin
      track_q <= 1'b1;
      age_q   <= 8'd1;
      pass_q  <= 3'd0;
      opens_q <= {2'd0, bank_req_open};
    end else if (track_q) begin
      if (bank_req_open && (opens_q != 3'd7)) begin
        opens_q <= opens_q + 3'd1;
      end
      if (age_q != 8'hff) begin
        age_q <= age_q + 8'd1;
      end
      if (arb_grant[!track_core_q] && (pass_q != 3'd7)) begin
        pass_q <= pass_q + 3'd1;
      end
      if (track_grant || !track_ok) begin
        track_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && track_q) begin
      wait_passed : assert (pass_q <= PASS_MAX);
      wait_p0 : assert (age_q <= WAIT_MAX);
      // helper invariants: every cycle of the wait is a request slot or part
      // of a closed run, and the head is granted in the slot after its last
      // pass
      wait_opens : assert (opens_q <= PASS_MAX + 1);
      wait_age_split : assert (age_q <= opens_q * (GAP_MAX + 1) + gap_q);
    end
  end

endmodule
