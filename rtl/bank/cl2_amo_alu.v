// Far-atomic ALU for the RISC-V A-extension AMOs on one word of a line.
module cl2_amo_alu (
    clk,
    rst_n,
    pipe_amo_valid,
    pipe_amo_op,
    pipe_amo_size,
    pipe_amo_index,
    pipe_amo_data,
    pipe_amo_line,
    amo_valid_c1,
    amo_old_c1,
    amo_word_c1,
    amo_word_index_c1
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_W = 64;
  localparam integer HALF_W = 32;
  localparam integer WORD_INDEX_W = 3;
  localparam integer INDEX_W = WORD_INDEX_W + 1;

  input wire clk;
  input wire rst_n;

  // OPERATION, CYCLE 0
  input wire pipe_amo_valid;
  input wire [CL2_AMO_OP_W-1:0] pipe_amo_op;
  input wire pipe_amo_size;  // 0 for 32 bits, 1 for 64 bits
  input wire [INDEX_W-1:0] pipe_amo_index;  // 32-bit word in the line (PA[5:2])
  input wire [CL2_AMO_W-1:0] pipe_amo_data;
  input wire [CL2_LINE_W-1:0] pipe_amo_line;

  // RESULT, CYCLE 1
  // Combinational from the stage registers, so the caller can merge the word
  // into its line before registering it.
  output reg amo_valid_c1;
  output wire [CL2_AMO_W-1:0] amo_old_c1;  // 32-bit results sign-extended
  output wire [WORD_W-1:0] amo_word_c1;  // new value of the whole 64-bit word
  output wire [WORD_INDEX_W-1:0] amo_word_index_c1;

  // OPERAND SELECT
  // A 32-bit operation works on sign-extended operands. This also gives the
  // right order for minu and maxu, because sign extension keeps the unsigned
  // order of 32-bit values.
  wire [WORD_INDEX_W-1:0] word_index = pipe_amo_index[INDEX_W-1:1];
  wire upper_half = pipe_amo_index[0];
  wire [WORD_W-1:0] word = pipe_amo_line[word_index*WORD_W+:WORD_W];
  wire [HALF_W-1:0] half = upper_half ? word[WORD_W-1:HALF_W] : word[HALF_W-1:0];
  wire [WORD_W-1:0] old_value = pipe_amo_size ? word : {{HALF_W{half[HALF_W-1]}}, half};
  wire [      WORD_W-1:0] operand = pipe_amo_size ? pipe_amo_data
                                  : {{HALF_W{pipe_amo_data[HALF_W-1]}}, pipe_amo_data[HALF_W-1:0]};

  // LOW HALF ARITHMETIC
  // The 64-bit add and compares are split at bit 32 over the two stages,
  // because a full-width carry chain after the word select does not fit in
  // one cycle.
  wire [HALF_W:0] low_sum = {1'b0, old_value[HALF_W-1:0]} + {1'b0, operand[HALF_W-1:0]};
  wire low_less = old_value[HALF_W-1:0] < operand[HALF_W-1:0];

  // STAGE 1
  reg [CL2_AMO_OP_W-1:0] op_c1;
  reg size_c1;
  reg upper_half_c1;
  reg [WORD_INDEX_W-1:0] word_index_c1;
  reg [WORD_W-1:0] word_c1;
  reg [WORD_W-1:0] old_c1;
  reg [WORD_W-1:0] operand_c1;
  reg [HALF_W:0] low_sum_c1;
  reg low_less_c1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amo_valid_c1 <= 1'b0;
    end else begin
      amo_valid_c1 <= pipe_amo_valid;
    end
  end

  always @(posedge clk) begin
    if (pipe_amo_valid) begin
      op_c1         <= pipe_amo_op;
      size_c1       <= pipe_amo_size;
      upper_half_c1 <= upper_half;
      word_index_c1 <= word_index;
      word_c1       <= word;
      old_c1        <= old_value;
      operand_c1    <= operand;
      low_sum_c1    <= low_sum;
      low_less_c1   <= low_less;
    end
  end

  // HIGH HALF ARITHMETIC
  wire [HALF_W-1:0] old_high_c1 = old_c1[WORD_W-1:HALF_W];
  wire [HALF_W-1:0] operand_high_c1 = operand_c1[WORD_W-1:HALF_W];
  wire [HALF_W-1:0] carry_c1 = {{(HALF_W - 1) {1'b0}}, low_sum_c1[HALF_W]};
  wire [HALF_W-1:0] high_sum_c1 = old_high_c1 + operand_high_c1 + carry_c1;
  wire signed [HALF_W-1:0] old_high_signed_c1 = old_high_c1;
  wire signed [HALF_W-1:0] operand_high_signed_c1 = operand_high_c1;
  wire high_equal_c1 = old_high_c1 == operand_high_c1;
  wire high_less_signed_c1 = old_high_signed_c1 < operand_high_signed_c1;
  wire high_less_unsigned_c1 = old_high_c1 < operand_high_c1;
  wire less_signed_c1 = high_less_signed_c1 || (high_equal_c1 && low_less_c1);
  wire less_unsigned_c1 = high_less_unsigned_c1 || (high_equal_c1 && low_less_c1);
  wire [WORD_W-1:0] sum_c1 = {high_sum_c1, low_sum_c1[HALF_W-1:0]};

  // ALU
  reg [WORD_W-1:0] result_c1;

  always @(*) begin
    case (op_c1)
      CL2_AMO_SWAP: result_c1 = operand_c1;
      CL2_AMO_ADD:  result_c1 = sum_c1;
      CL2_AMO_AND:  result_c1 = old_c1 & operand_c1;
      CL2_AMO_OR:   result_c1 = old_c1 | operand_c1;
      CL2_AMO_XOR:  result_c1 = old_c1 ^ operand_c1;
      CL2_AMO_MIN:  result_c1 = less_signed_c1 ? old_c1 : operand_c1;
      CL2_AMO_MAX:  result_c1 = less_signed_c1 ? operand_c1 : old_c1;
      CL2_AMO_MINU: result_c1 = less_unsigned_c1 ? old_c1 : operand_c1;
      CL2_AMO_MAXU: result_c1 = less_unsigned_c1 ? operand_c1 : old_c1;
      default:      result_c1 = old_c1;
    endcase
  end

  // WORD MERGE
  assign amo_word_c1 = size_c1 ? result_c1
                     : upper_half_c1 ? {result_c1[HALF_W-1:0], word_c1[HALF_W-1:0]}
                     : {word_c1[WORD_W-1:HALF_W], result_c1[HALF_W-1:0]};
  assign amo_old_c1 = old_c1;
  assign amo_word_index_c1 = word_index_c1;

endmodule
