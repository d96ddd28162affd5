// Read and write port selection of the line buffers and the half select of line buffer B.
module cl2_bank_buffer (
    clk,
    rst_n,
    pipe_lb_re,
    pipe_lb_rsel,
    pipe_lb_raddr,
    rsp_lb_re,
    rsp_lb_rsel,
    rsp_lb_raddr,
    lba_re,
    lba_raddr,
    pipe_lbb_we,
    pipe_lbb_waddr,
    pipe_lbb_wdata,
    mrg_lbb_we,
    mrg_lbb_waddr,
    mrg_lbb_wdata,
    lbb_re,
    lbb_raddr,
    lbb_we,
    lbb_waddr,
    lbb_wdata,
    lbb_lo_rdata,
    lbb_hi_rdata,
    lbb_rdata
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // READ REQUESTS
  // Bit 0 of a read address is the half of the line.
  input wire pipe_lb_re;
  input wire pipe_lb_rsel;  // 1 reads line buffer B
  input wire [CL2_MSHR_W:0] pipe_lb_raddr;
  input wire rsp_lb_re;
  input wire rsp_lb_rsel;
  input wire [CL2_MSHR_W:0] rsp_lb_raddr;

  // LINE BUFFER A READ PORT
  output wire lba_re;
  output wire [CL2_MSHR_W:0] lba_raddr;

  // LINE BUFFER B WRITE REQUESTS
  input wire pipe_lbb_we;
  input wire [CL2_MSHR_W-1:0] pipe_lbb_waddr;
  input wire [CL2_LINE_W-1:0] pipe_lbb_wdata;
  input wire mrg_lbb_we;
  input wire [CL2_MSHR_W-1:0] mrg_lbb_waddr;
  input wire [CL2_LINE_W-1:0] mrg_lbb_wdata;

  // LINE BUFFER B PORTS
  output wire lbb_re;
  output wire [CL2_MSHR_W:0] lbb_raddr;
  output wire lbb_we;
  output wire [CL2_MSHR_W-1:0] lbb_waddr;
  output wire [CL2_LINE_W-1:0] lbb_wdata;
  input wire [CL2_BEAT_W-1:0] lbb_lo_rdata;
  input wire [CL2_BEAT_W-1:0] lbb_hi_rdata;
  output wire [CL2_BEAT_W-1:0] lbb_rdata;

  // READ PORT SELECTION
  // The pipeline and the response unit never read one buffer in the same
  // cycle (a_lba_read_alone and a_lbb_read_alone), so the pipeline's address
  // is simply taken first.
  wire lba_re_pipe = pipe_lb_re && !pipe_lb_rsel;
  wire lba_re_rsp = rsp_lb_re && !rsp_lb_rsel;
  wire lbb_re_pipe = pipe_lb_re && pipe_lb_rsel;
  wire lbb_re_rsp = rsp_lb_re && rsp_lb_rsel;

  assign lba_re = lba_re_pipe || lba_re_rsp;
  assign lba_raddr = lba_re_pipe ? pipe_lb_raddr : rsp_lb_raddr;
  assign lbb_re = lbb_re_pipe || lbb_re_rsp;
  assign lbb_raddr = lbb_re_pipe ? pipe_lb_raddr : rsp_lb_raddr;

  // WRITE PORT SELECTION
  // Line buffer B is written a whole line at a time. An SRSP message with
  // data retries while the merge path writes, so the two writers never meet.
  assign lbb_we = pipe_lbb_we || mrg_lbb_we;
  assign lbb_waddr = mrg_lbb_we ? mrg_lbb_waddr : pipe_lbb_waddr;
  assign lbb_wdata = mrg_lbb_we ? mrg_lbb_wdata : pipe_lbb_wdata;

  // HALF SELECT
  // The half of a read is held until its data leaves the RAM two cycles on.
  reg lbb_re_q;
  reg lbb_half_q1;
  reg lbb_half_q2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lbb_re_q <= 1'b0;
    end else begin
      lbb_re_q <= lbb_re;
    end
  end

  always @(posedge clk) begin
    if (lbb_re) begin
      lbb_half_q1 <= lbb_raddr[0];
    end
    if (lbb_re_q) begin
      lbb_half_q2 <= lbb_half_q1;
    end
  end

  assign lbb_rdata = lbb_half_q2 ? lbb_hi_rdata : lbb_lo_rdata;

endmodule
