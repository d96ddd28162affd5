// Bank data array, one line wide, sub-banked by way, with SECDED per 64-bit word.
module cl2_data_array #(
    parameter integer SETS    = 512,
    parameter integer HAS_ECC = 1
) (
    clk,
    rst_n,
    pipe_dcmd_valid,
    pipe_dcmd_write,
    pipe_dcmd_set,
    pipe_dcmd_way,
    pipe_dat_wdata,
    vic_take_poison,
    dat_rd_valid,
    dat_rd_line,
    dat_rd_corrected,
    dat_rd_uncorrectable,
    dat_rd_syndrome,
    dat_rd_corr_word,
    dat_rd_uncorr_word
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SET_W = $clog2(SETS);
  localparam integer WORD_W = 64;
  localparam integer CHECK_W = CL2_SYNDROME_W;
  localparam integer WORDS = CL2_LINE_W / WORD_W;
  localparam integer SUBBANKS = 4;
  localparam integer SUBBANK_W = 2;
  localparam integer WAY_LOW_W = CL2_WAY_W - SUBBANK_W;
  localparam integer ROWS = SETS * (CL2_WAYS / SUBBANKS);
  localparam integer ROW_W = SET_W + WAY_LOW_W;
  localparam integer STORED_W = (HAS_ECC != 0) ? CL2_LINE_W + CL2_ECC_W : CL2_LINE_W;

  input wire clk;
  input wire rst_n;

  // COMMAND IN CYCLE T-1, WRITE DATA IN CYCLE T
  input wire pipe_dcmd_valid;
  input wire pipe_dcmd_write;
  input wire [SET_W-1:0] pipe_dcmd_set;
  input wire [CL2_WAY_W-1:0] pipe_dcmd_way;
  input wire [CL2_LINE_W-1:0] pipe_dat_wdata;
  /* verilator lint_off UNUSEDSIGNAL */  // no check bits to poison without ECC
  input wire [WORDS-1:0] vic_take_poison;  // uncorrectable words of a line taken from a victim
  /* verilator lint_on UNUSEDSIGNAL */

  // READ RESULT, CYCLE T+4
  output reg dat_rd_valid;
  output reg [CL2_LINE_W-1:0] dat_rd_line;
  output reg dat_rd_corrected;
  output reg dat_rd_uncorrectable;
  output reg [CL2_SYNDROME_W-1:0] dat_rd_syndrome;
  output reg [WORDS-1:0] dat_rd_corr_word;  // per 64-bit word, 0 without a read
  output reg [WORDS-1:0] dat_rd_uncorr_word;

  // ROW LAYOUT
  // Data word w is held in bits [64w+63:64w] and its check bits in
  // [512+8w+7:512+8w]. A poisoned word is stored with check bits 0 and 1
  // inverted, which reads decode as a double error with syndrome 03h.
  localparam [CHECK_W-1:0] POISON = 8'h03;
  wire [STORED_W-1:0] stored_wdata;

  generate
    if (HAS_ECC != 0) begin : g_encode
      wire [CL2_ECC_W-1:0] check;
      genvar w;
      for (w = 0; w < WORDS; w = w + 1) begin : g_word
        wire [CHECK_W-1:0] fresh;

        cl2_secded_enc u_enc (
            .data (pipe_dat_wdata[w*WORD_W+:WORD_W]),
            .check(fresh)
        );

        assign check[w*CHECK_W+:CHECK_W] = fresh ^ (vic_take_poison[w] ? POISON : {CHECK_W{1'b0}});
      end
      assign stored_wdata = {check, pipe_dat_wdata};
    end else begin : g_no_encode
      assign stored_wdata = pipe_dat_wdata;
    end
  endgenerate

  // COMMAND REGISTERS
  // Ways 4k to 4k+3 live in sub-bank k, one row per set and way. The command
  // arrives a cycle ahead. Row and write flag are registered per sub-bank and
  // drive its macros straight from flops in cycle t. The enables are decoded
  // after one valid flop and the sub-bank number, because the victim way
  // that selects the sub-bank is settled late in the cycle before.
  wire [SUBBANK_W-1:0] cmd_subbank = pipe_dcmd_way[CL2_WAY_W-1-:SUBBANK_W];
  wire [ROW_W-1:0] cmd_row = {pipe_dcmd_set, pipe_dcmd_way[WAY_LOW_W-1:0]};
  wire [SUBBANKS-1:0] subbank_en;
  reg [SUBBANKS-1:0] subbank_we;
  reg [ROW_W-1:0] subbank_row[0:SUBBANKS-1];
  reg valid_c0;
  reg read_c0;
  reg [SUBBANK_W-1:0] subbank_c0;
  wire [STORED_W-1:0] subbank_rdata[0:SUBBANKS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c0   <= 1'b0;
      read_c0    <= 1'b0;
      subbank_c0 <= {SUBBANK_W{1'b0}};
    end else begin
      valid_c0   <= pipe_dcmd_valid;
      read_c0    <= pipe_dcmd_valid && !pipe_dcmd_write;
      subbank_c0 <= cmd_subbank;
    end
  end

  genvar k;
  generate
    for (k = 0; k < SUBBANKS; k = k + 1) begin : g_subbank
      assign subbank_en[k] = valid_c0 && (subbank_c0 == k);

      // The row and write flag are loaded every cycle and only matter with
      // the enable.
      always @(posedge clk) begin
        subbank_we[k]  <= pipe_dcmd_write;
        subbank_row[k] <= cmd_row;
      end

      cl2_ram_sp #(
          .DEPTH(ROWS),
          .WIDTH(STORED_W)
      ) u_ram (
          .clk  (clk),
          .en   (subbank_en[k]),
          .we   (subbank_we[k]),
          .addr (subbank_row[k]),
          .wdata(stored_wdata),
          .rdata(subbank_rdata[k])
      );
    end
  endgenerate

  // READ TRACKING, CYCLES T+1 AND T+2
  reg                 read_c1;
  reg                 read_c2;
  reg [SUBBANK_W-1:0] subbank_c1;
  reg [SUBBANK_W-1:0] subbank_c2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_c1    <= 1'b0;
      read_c2    <= 1'b0;
      subbank_c1 <= {SUBBANK_W{1'b0}};
      subbank_c2 <= {SUBBANK_W{1'b0}};
    end else begin
      read_c1    <= read_c0;
      read_c2    <= read_c1;
      subbank_c1 <= subbank_c0;
      subbank_c2 <= subbank_c1;
    end
  end

  wire [  STORED_W-1:0] raw_c2 = subbank_rdata[subbank_c2];

  // WORD CHECK, CYCLE T+2
  reg                   read_c3;
  reg  [CL2_LINE_W-1:0] line_c3;
  reg  [     WORDS-1:0] single_c3;
  reg  [     WORDS-1:0] double_c3;
  reg  [ CL2_ECC_W-1:0] syndrome_c3;
  wire [CL2_LINE_W-1:0] line_c2;
  wire [     WORDS-1:0] single_c2;
  wire [     WORDS-1:0] double_c2;
  wire [ CL2_ECC_W-1:0] syndrome_c2;

  generate
    if (HAS_ECC != 0) begin : g_decode
      genvar w;
      for (w = 0; w < WORDS; w = w + 1) begin : g_word
        cl2_secded_dec u_dec (
            .data      (raw_c2[w*WORD_W+:WORD_W]),
            .check     (raw_c2[CL2_LINE_W+w*CHECK_W+:CHECK_W]),
            .corrected (line_c2[w*WORD_W+:WORD_W]),
            .single_err(single_c2[w]),
            .double_err(double_c2[w]),
            .syndrome  (syndrome_c2[w*CHECK_W+:CHECK_W])
        );
      end
    end else begin : g_no_decode
      assign line_c2     = raw_c2;
      assign single_c2   = {WORDS{1'b0}};
      assign double_c2   = {WORDS{1'b0}};
      assign syndrome_c2 = {CL2_ECC_W{1'b0}};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_c3   <= 1'b0;
      single_c3 <= {WORDS{1'b0}};
      double_c3 <= {WORDS{1'b0}};
    end else begin
      read_c3   <= read_c2;
      single_c3 <= read_c2 ? single_c2 : {WORDS{1'b0}};
      double_c3 <= read_c2 ? double_c2 : {WORDS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (read_c2) begin
      line_c3     <= line_c2;
      syndrome_c3 <= syndrome_c2;
    end
  end

  // LINE SUMMARY, CYCLE T+3
  wire    [  WORDS-1:0] failing_c3 = single_c3 | double_c3;
  reg     [CHECK_W-1:0] first_syndrome_c3;
  integer               i;

  always @(*) begin
    first_syndrome_c3 = {CHECK_W{1'b0}};
    for (i = WORDS - 1; i >= 0; i = i - 1) begin
      if (failing_c3[i]) begin
        first_syndrome_c3 = syndrome_c3[i*CHECK_W+:CHECK_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_rd_valid         <= 1'b0;
      dat_rd_corrected     <= 1'b0;
      dat_rd_uncorrectable <= 1'b0;
      dat_rd_syndrome      <= {CL2_SYNDROME_W{1'b0}};
      dat_rd_corr_word     <= {WORDS{1'b0}};
      dat_rd_uncorr_word   <= {WORDS{1'b0}};
    end else begin
      dat_rd_valid         <= read_c3;
      dat_rd_corrected     <= |single_c3;
      dat_rd_uncorrectable <= |double_c3;
      dat_rd_syndrome      <= first_syndrome_c3;
      dat_rd_corr_word     <= single_c3;
      dat_rd_uncorr_word   <= double_c3;
    end
  end

  always @(posedge clk) begin
    if (read_c3) begin
      dat_rd_line <= line_c3;
    end
  end

endmodule
