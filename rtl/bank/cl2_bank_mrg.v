// Bank merge path: operand store, read capture, merge unit and result write to line buffer B.
module cl2_bank_mrg #(
    parameter integer HAS_ECC = 1
) (
    clk,
    rst_n,
    pipe_p0_alloc,
    pipe_p0_alloc_mshr,
    xbar_req_addr,
    xbar_req_amo_op,
    xbar_req_amo_size,
    xbar_req_amo_data,
    xbar_req_wdata,
    xbar_req_wstrb,
    pipe_p4_rmw,
    pipe_p4_rmw_kind,
    pipe_p4_rmw_full,
    pipe_p4_rmw_nodata,
    pipe_p4_mshr,
    pipe_p4_line,
    pipe_p4_rsp_dest,
    pipe_p4_rsp_txn,
    dat_rd_valid,
    dat_rd_line,
    dat_rd_corr_word,
    dat_rd_uncorr_word,
    dat_rd_syndrome,
    mrg_lbb_we,
    mrg_lbb_waddr,
    mrg_lbb_wdata,
    mrg_lbb_busy,
    mrg_done_v,
    mrg_done_mshr,
    mrg_done_write,
    mrg_amo_v,
    mrg_amo_dest,
    mrg_amo_txn,
    mrg_amo_status,
    mrg_amo_old,
    mrg_ecc_v,
    mrg_ecc_uncorr,
    mrg_ecc_syndrome,
    mrg_ecc_line
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer OPND_W = CL2_AMO_OP_W + 1 + CL2_OFFSET_W + CL2_AMO_W;
  localparam integer DELAY = 5;  // P4 to the cycle before the result write

  input wire clk;
  input wire rst_n;

  // AMO OPERANDS, STORED AT ALLOCATION
  input wire pipe_p0_alloc;
  input wire [CL2_MSHR_W-1:0] pipe_p0_alloc_mshr;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CL2_PA_W-1:0] xbar_req_addr;  // only the offset in the line is kept
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CL2_AMO_OP_W-1:0] xbar_req_amo_op;
  input wire xbar_req_amo_size;
  input wire [CL2_AMO_W-1:0] xbar_req_amo_data;
  input wire [CL2_LINE_W-1:0] xbar_req_wdata;  // I/O write line
  input wire [CL2_STRB_W-1:0] xbar_req_wstrb;

  // MERGE STARTED AT P4, THE LINE READ IN THE SAME SLOT
  input wire pipe_p4_rmw;
  input wire [CL2_RMW_KIND_W-1:0] pipe_p4_rmw_kind;
  input wire pipe_p4_rmw_full;  // every byte is written
  input wire pipe_p4_rmw_nodata;  // no line was read, the way was empty
  input wire [CL2_MSHR_W-1:0] pipe_p4_mshr;
  input wire [CL2_LA_W-1:0] pipe_p4_line;
  input wire [CL2_SRC_W-1:0] pipe_p4_rsp_dest;
  input wire [CL2_TXN_W-1:0] pipe_p4_rsp_txn;

  // DATA ARRAY READ RESULT
  input wire dat_rd_valid;
  input wire [CL2_LINE_W-1:0] dat_rd_line;
  input wire [CL2_WORDS-1:0] dat_rd_corr_word;
  input wire [CL2_WORDS-1:0] dat_rd_uncorr_word;
  input wire [CL2_SYNDROME_W-1:0] dat_rd_syndrome;

  // RESULT INTO LINE BUFFER B, A FULL LINE
  output wire mrg_lbb_we;
  output wire [CL2_MSHR_W-1:0] mrg_lbb_waddr;
  output wire [CL2_LINE_W-1:0] mrg_lbb_wdata;
  output wire mrg_lbb_busy;  // a result write in the next cycle

  // RESULT TO THE MSHR FILE
  output wire mrg_done_v;
  output wire [CL2_MSHR_W-1:0] mrg_done_mshr;
  output wire mrg_done_write;

  // AMORESULT BEAT
  output wire mrg_amo_v;
  output wire [CL2_SRC_W-1:0] mrg_amo_dest;
  output wire [CL2_TXN_W-1:0] mrg_amo_txn;
  output wire [CL2_STATUS_W-1:0] mrg_amo_status;
  output wire [CL2_AMO_W-1:0] mrg_amo_old;

  // ECC EVENT OF THE MERGE READ
  output wire mrg_ecc_v;
  output wire mrg_ecc_uncorr;
  output wire [CL2_SYNDROME_W-1:0] mrg_ecc_syndrome;
  output wire [CL2_LA_W-1:0] mrg_ecc_line;

  // OPERAND STORE
  // One row per MSHR, written when a request allocates its entry and read two
  // cycles after the merge starts, so the row arrives with the line.
  wire [OPND_W-1:0] opnd_wdata = {
    xbar_req_amo_op, xbar_req_amo_size, xbar_req_addr[CL2_OFFSET_W-1:0], xbar_req_amo_data
  };
  wire [OPND_W-1:0] opnd_rdata;

  // MERGE STAGES AFTER P4
  // Stage k holds the operation k cycles after its P4.
  reg [DELAY:1] stage_v;
  reg [CL2_RMW_KIND_W-1:0] kind_q[1:4];
  reg [4:1] full_q;
  reg [4:1] nodata_q;
  reg [CL2_MSHR_W-1:0] mshr_q[1:4];
  reg [CL2_LA_W-1:0] line_q[1:4];
  reg [CL2_SRC_W-1:0] dest_q[1:6];
  reg [CL2_TXN_W-1:0] txn_q[1:6];
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_v <= {DELAY{1'b0}};
    end else begin
      stage_v <= {stage_v[DELAY-1:1], pipe_p4_rmw};
    end
  end

  always @(posedge clk) begin
    kind_q[1] <= pipe_p4_rmw_kind;
    full_q    <= {full_q[3:1], pipe_p4_rmw_full};
    nodata_q  <= {nodata_q[3:1], pipe_p4_rmw_nodata};
    mshr_q[1] <= pipe_p4_mshr;
    line_q[1] <= pipe_p4_line;
    dest_q[1] <= pipe_p4_rsp_dest;
    txn_q[1]  <= pipe_p4_rsp_txn;
    for (k = 2; k <= 4; k = k + 1) begin
      kind_q[k] <= kind_q[k-1];
      mshr_q[k] <= mshr_q[k-1];
      line_q[k] <= line_q[k-1];
    end
    for (k = 2; k <= 6; k = k + 1) begin
      dest_q[k] <= dest_q[k-1];
      txn_q[k]  <= txn_q[k-1];
    end
  end

  cl2_ram_1r1w #(
      .DEPTH(CL2_MSHRS),
      .WIDTH(OPND_W)
  ) u_opnd (
      .clk  (clk),
      .re   (stage_v[2]),
      .raddr(mshr_q[2]),
      .rdata(opnd_rdata),
      .we   (pipe_p0_alloc),
      .waddr(pipe_p0_alloc_mshr),
      .wdata(opnd_wdata)
  );

  // I/O WRITE DATA, STORED LIKE THE OPERANDS
  wire [CL2_LINE_W+CL2_STRB_W-1:0] wdat_rdata;

  cl2_ram_1r1w #(
      .DEPTH(CL2_MSHRS),
      .WIDTH(CL2_LINE_W + CL2_STRB_W)
  ) u_wdat (
      .clk  (clk),
      .re   (stage_v[2]),
      .raddr(mshr_q[2]),
      .rdata(wdat_rdata),
      .we   (pipe_p0_alloc),
      .waddr(pipe_p0_alloc_mshr),
      .wdata({xbar_req_wstrb, xbar_req_wdata})
  );

  // MERGE UNIT
  // The line reaches the read register four cycles after P4.
  // A whole-line write replaces every word, so the flags of the old words are
  // dropped, and it starts without a read when its way held no line.
  wire rmw_in_valid = stage_v[4] && (dat_rd_valid || nodata_q[4]);
  wire [CL2_WORDS-1:0] in_uncorr = full_q[4] ? {CL2_WORDS{1'b0}} : dat_rd_uncorr_word;
  wire [CL2_WORDS-1:0] in_corr = full_q[4] ? {CL2_WORDS{1'b0}} : dat_rd_corr_word;
  wire rmw_out_valid;
  wire [CL2_RMW_KIND_W-1:0] rmw_out_kind;
  wire [CL2_MSHR_W-1:0] rmw_out_mshr;
  wire [CL2_LINE_W-1:0] rmw_out_line;
  wire rmw_out_write;
  wire [CL2_STATUS_W-1:0] rmw_out_err;
  wire [CL2_AMO_W-1:0] rmw_out_old;

  cl2_bank_rmw u_rmw (
      .clk            (clk),
      .rst_n          (rst_n),
      .rmw_in_valid   (rmw_in_valid),
      .rmw_in_kind    (kind_q[4]),
      .rmw_in_mshr    (mshr_q[4]),
      .rmw_in_line    (dat_rd_line),
      .rmw_in_uncorr  (in_uncorr),
      .rmw_in_corr    (in_corr),
      .rmw_in_amo_op  (opnd_rdata[OPND_W-1-:CL2_AMO_OP_W]),
      .rmw_in_amo_size(opnd_rdata[CL2_OFFSET_W+CL2_AMO_W]),
      .rmw_in_offset  (opnd_rdata[CL2_AMO_W+:CL2_OFFSET_W]),
      .rmw_in_amo_data(opnd_rdata[CL2_AMO_W-1:0]),
      .rmw_in_wdata   (wdat_rdata[CL2_LINE_W-1:0]),
      .rmw_in_wstrb   (wdat_rdata[CL2_LINE_W+:CL2_STRB_W]),
      .rmw_out_valid  (rmw_out_valid),
      .rmw_out_kind   (rmw_out_kind),
      .rmw_out_mshr   (rmw_out_mshr),
      .rmw_out_line   (rmw_out_line),
      .rmw_out_write  (rmw_out_write),
      .rmw_out_err    (rmw_out_err),
      .rmw_out_old    (rmw_out_old)
  );

  // ECC EVENT
  // The ECC inputs are zero without ECC, so the event never fires there.
  wire read_flags = |{dat_rd_corr_word, dat_rd_uncorr_word};

  assign mrg_ecc_v        = (HAS_ECC != 0) && rmw_in_valid && read_flags;
  assign mrg_ecc_uncorr   = |dat_rd_uncorr_word;
  assign mrg_ecc_syndrome = dat_rd_syndrome;
  assign mrg_ecc_line     = line_q[4];

  // AMORESULT
  assign mrg_amo_v        = rmw_out_valid && (rmw_out_kind == CL2_RMW_AMO);
  assign mrg_amo_dest     = dest_q[6];
  assign mrg_amo_txn      = txn_q[6];
  assign mrg_amo_status   = rmw_out_err;
  assign mrg_amo_old      = rmw_out_old;

  // LINE BUFFER WRITE
  // Line buffer B is written a full line per cycle, so the result goes in
  // at once, six cycles after P4.
  reg                  done_v_q;
  reg                  done_write_q;
  reg [CL2_MSHR_W-1:0] done_mshr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_v_q     <= 1'b0;
      done_write_q <= 1'b0;
    end else begin
      done_v_q     <= rmw_out_valid;
      done_write_q <= rmw_out_valid && rmw_out_write;
    end
  end

  always @(posedge clk) begin
    done_mshr_q <= rmw_out_mshr;
  end

  assign mrg_lbb_we = rmw_out_valid && rmw_out_write;
  assign mrg_lbb_waddr = rmw_out_mshr;
  assign mrg_lbb_wdata = rmw_out_line;
  assign mrg_lbb_busy = stage_v[5];

  // The result is ready for its write slot a cycle after the buffer write.
  assign mrg_done_v = done_v_q;
  assign mrg_done_mshr = done_mshr_q;
  assign mrg_done_write = done_write_q;

endmodule
