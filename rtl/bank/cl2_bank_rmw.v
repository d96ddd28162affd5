// Bank merge path for AMOs, I/O byte merges and scrub rewrites, two cycles.
module cl2_bank_rmw (
    clk,
    rst_n,
    rmw_in_valid,
    rmw_in_kind,
    rmw_in_mshr,
    rmw_in_line,
    rmw_in_uncorr,
    rmw_in_corr,
    rmw_in_amo_op,
    rmw_in_amo_size,
    rmw_in_offset,
    rmw_in_amo_data,
    rmw_in_wdata,
    rmw_in_wstrb,
    rmw_out_valid,
    rmw_out_kind,
    rmw_out_mshr,
    rmw_out_line,
    rmw_out_write,
    rmw_out_err,
    rmw_out_old
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer KIND_W = 2;
  localparam [KIND_W-1:0] KIND_AMO = 2'd0;
  localparam [KIND_W-1:0] KIND_MERGE = 2'd1;
  localparam [KIND_W-1:0] KIND_SCRUB = 2'd2;
  localparam integer WORD_W = CL2_LINE_W / CL2_WORDS;
  localparam integer WORD_INDEX_W = 3;
  localparam integer INDEX_W = WORD_INDEX_W + 1;
  localparam integer BYTE_W = 8;

  input wire clk;
  input wire rst_n;

  // OPERATION, CYCLE 0
  input wire rmw_in_valid;
  input wire [KIND_W-1:0] rmw_in_kind;
  input wire [CL2_MSHR_W-1:0] rmw_in_mshr;
  input wire [CL2_LINE_W-1:0] rmw_in_line;  // corrected line
  input wire [CL2_WORDS-1:0] rmw_in_uncorr;
  input wire [CL2_WORDS-1:0] rmw_in_corr;
  input wire [CL2_AMO_OP_W-1:0] rmw_in_amo_op;
  input wire rmw_in_amo_size;  // 0 for 32 bits, 1 for 64 bits
  input wire [CL2_OFFSET_W-1:0] rmw_in_offset;
  input wire [CL2_AMO_W-1:0] rmw_in_amo_data;
  input wire [CL2_LINE_W-1:0] rmw_in_wdata;
  input wire [CL2_STRB_W-1:0] rmw_in_wstrb;

  // RESULT, CYCLE 2
  output reg rmw_out_valid;
  output reg [KIND_W-1:0] rmw_out_kind;
  output reg [CL2_MSHR_W-1:0] rmw_out_mshr;
  output reg [CL2_LINE_W-1:0] rmw_out_line;
  output reg rmw_out_write;
  output reg [CL2_STATUS_W-1:0] rmw_out_err;
  output reg [CL2_AMO_W-1:0] rmw_out_old;

  // DECODE
  wire is_amo = rmw_in_kind == KIND_AMO;
  wire is_merge = rmw_in_kind == KIND_MERGE;
  wire is_scrub = rmw_in_kind == KIND_SCRUB;
  wire any_uncorr = |rmw_in_uncorr;
  wire any_corr = |rmw_in_corr;
  wire misaligned = rmw_in_amo_size ? (rmw_in_offset[2:0] != 3'd0) : (rmw_in_offset[1:0] != 2'd0);

  // STATUS
  // A misaligned AMO is refused on its address alone, so its status does not
  // depend on the line it happens to read.
  wire amo_misaligned = is_amo && misaligned;
  wire [CL2_STATUS_W-1:0] status = amo_misaligned ? CL2_STATUS_BUS_ERR
                                 : any_uncorr ? CL2_STATUS_ECC_ERR
                                 : CL2_STATUS_OKAY;
  wire write = !amo_misaligned && !any_uncorr && (is_amo || is_merge || (is_scrub && any_corr));
  wire amo_start = rmw_in_valid && is_amo && write;
  wire merge_start = is_merge && write;

  // BYTE MERGE
  reg [CL2_LINE_W-1:0] merged_line;
  integer b;

  always @(*) begin
    for (b = 0; b < CL2_LINE_BYTES; b = b + 1) begin
      merged_line[b*BYTE_W+:BYTE_W] = rmw_in_wstrb[b] ? rmw_in_wdata[b*BYTE_W+:BYTE_W]
                                                      : rmw_in_line[b*BYTE_W+:BYTE_W];
    end
  end

  wire [CL2_LINE_W-1:0] base_line = merge_start ? merged_line : rmw_in_line;

  // ALU
  wire amo_valid_c1;
  wire [CL2_AMO_W-1:0] amo_old_c1;
  wire [WORD_W-1:0] amo_word_c1;
  wire [WORD_INDEX_W-1:0] amo_word_index_c1;

  cl2_amo_alu u_alu (
      .clk              (clk),
      .rst_n            (rst_n),
      .pipe_amo_valid   (amo_start),
      .pipe_amo_op      (rmw_in_amo_op),
      .pipe_amo_size    (rmw_in_amo_size),
      .pipe_amo_index   (rmw_in_offset[CL2_OFFSET_W-1-:INDEX_W]),
      .pipe_amo_data    (rmw_in_amo_data),
      .pipe_amo_line    (rmw_in_line),
      .amo_valid_c1     (amo_valid_c1),
      .amo_old_c1       (amo_old_c1),
      .amo_word_c1      (amo_word_c1),
      .amo_word_index_c1(amo_word_index_c1)
  );

  // STAGE 1
  reg valid_c1;
  reg [KIND_W-1:0] kind_c1;
  reg [CL2_MSHR_W-1:0] mshr_c1;
  reg [CL2_LINE_W-1:0] line_c1;
  reg write_c1;
  reg [CL2_STATUS_W-1:0] status_c1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c1  <= 1'b0;
      write_c1  <= 1'b0;
      status_c1 <= CL2_STATUS_OKAY;
    end else begin
      valid_c1  <= rmw_in_valid;
      write_c1  <= rmw_in_valid && write;
      status_c1 <= rmw_in_valid ? status : CL2_STATUS_OKAY;
    end
  end

  always @(posedge clk) begin
    if (rmw_in_valid) begin
      kind_c1 <= rmw_in_kind;
      mshr_c1 <= rmw_in_mshr;
      line_c1 <= base_line;
    end
  end

  // WORD MERGE
  wire [CL2_WORDS-1:0] amo_word_hit_c1 = {{(CL2_WORDS - 1) {1'b0}}, amo_valid_c1} << amo_word_index_c1;
  reg [CL2_LINE_W-1:0] new_line_c1;
  integer w;

  always @(*) begin
    for (w = 0; w < CL2_WORDS; w = w + 1) begin
      new_line_c1[w*WORD_W+:WORD_W] = amo_word_hit_c1[w] ? amo_word_c1 : line_c1[w*WORD_W+:WORD_W];
    end
  end

  wire [CL2_AMO_W-1:0] old_c1 = amo_valid_c1 ? amo_old_c1 : {CL2_AMO_W{1'b0}};

  // STAGE 2
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_out_valid <= 1'b0;
      rmw_out_write <= 1'b0;
      rmw_out_err   <= CL2_STATUS_OKAY;
    end else begin
      rmw_out_valid <= valid_c1;
      rmw_out_write <= write_c1;
      rmw_out_err   <= status_c1;
    end
  end

  always @(posedge clk) begin
    if (valid_c1) begin
      rmw_out_kind <= kind_c1;
      rmw_out_mshr <= mshr_c1;
      rmw_out_line <= new_line_c1;
      rmw_out_old  <= old_c1;
    end
  end

endmodule
