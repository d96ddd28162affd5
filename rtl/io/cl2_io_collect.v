// Word collector of the I/O write assembler, which merges narrow W beats into whole words.
module cl2_io_collect (
    clk,
    beat_valid,
    beat_half,
    beat_strb,
    beat_data,
    word_data
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, each unit uses a few
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANES = CL2_BEAT_BYTES;

  input wire clk;
  input wire beat_valid;
  input wire beat_half;
  input wire [LANES-1:0] beat_strb;
  input wire [CL2_BEAT_W-1:0] beat_data;
  output reg [CL2_BEAT_W-1:0] word_data;  // beat merged into its word

  // One word per line half. A wrapping burst can leave a half and come back
  // to it within one line, and the slot arrays have no byte mask, so every
  // rewrite of a half must carry the bytes written before.
  reg [CL2_BEAT_W-1:0] word_q[0:1];

  // MERGE
  always @(*) begin : merge
    integer i;

    for (i = 0; i < LANES; i = i + 1) begin
      word_data[i*8+:8] = beat_strb[i] ? beat_data[i*8+:8] : word_q[beat_half][i*8+:8];
    end
  end

  // Bytes left over from an earlier line are written with the word, but no
  // strobe of the new line covers them.
  always @(posedge clk) begin
    if (beat_valid) begin
      word_q[beat_half] <= word_data;
    end
  end

endmodule
