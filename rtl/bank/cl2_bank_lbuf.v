// Line buffer reads and writes of the pipeline, snooping-hit captures and victim reads.
module cl2_bank_lbuf (
    clk,
    rst_n,
    v_p1,
    inst_p1,
    lbsel_p1,
    mshr_p1,
    v_p2,
    inst_p2,
    lbsel_p2,
    mshr_p2,
    line_p3,
    lbsel_p3,
    v_p4,
    req_p4,
    in_p4,
    vsrc_p4,
    lbsel_p4,
    mshr_p4,
    line_p4,
    cap_p4,
    early_p4,
    early_way_p4,
    hit_way_p4,
    vic_read_p4,
    vic_free_idx,
    lba_rdata,
    lbb_rdata,
    wb_p4_data,
    vic_take_data,
    dat_rd_line,
    dat_rd_corrected,
    dat_rd_uncorrectable,
    dat_rd_syndrome,
    srp_lbb_we_p4,
    srp_lbb_idx_p4,
    lbb_busy_p3,
    lb_uncorr_p4,
    pipe_lb_re,
    pipe_lb_rsel,
    pipe_lb_raddr,
    pipe_lbb_we,
    pipe_lbb_waddr,
    pipe_lbb_wdata,
    pipe_dat_wdata,
    pipe_cap_ecc_v,
    pipe_cap_ecc_uncorr,
    pipe_cap_ecc_syndrome,
    pipe_cap_ecc_line,
    pipe_vic_rd_v,
    pipe_vic_rd_idx
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CAP_DEPTH = 4;

  // PORTS
  input wire clk;
  input wire rst_n;

  // INSTALLS AT P1 TO P4
  input wire v_p1;
  input wire inst_p1;
  input wire lbsel_p1;
  input wire [CL2_MSHR_W-1:0] mshr_p1;
  input wire v_p2;
  input wire inst_p2;
  input wire lbsel_p2;
  input wire [CL2_MSHR_W-1:0] mshr_p2;
  input wire [CL2_LA_W-1:0] line_p3;
  input wire lbsel_p3;
  input wire v_p4;
  input wire req_p4;
  input wire in_p4;
  input wire vsrc_p4;  // the install takes its line from a victim entry
  input wire lbsel_p4;
  input wire [CL2_MSHR_W-1:0] mshr_p4;
  input wire [CL2_LA_W-1:0] line_p4;

  // SNOOPING HIT AND VICTIM AT P4
  input wire cap_p4;  // the array read of a snooping hit goes into line buffer B
  input wire early_p4;
  input wire [CL2_WAY_W-1:0] early_way_p4;
  input wire [CL2_WAY_W-1:0] hit_way_p4;
  input wire vic_read_p4;  // a victim entry takes the array read
  input wire [CL2_VICTIM_W-1:0] vic_free_idx;

  // DATA
  input wire [CL2_BEAT_W-1:0] lba_rdata;
  input wire [CL2_BEAT_W-1:0] lbb_rdata;
  input wire [CL2_LINE_W-1:0] wb_p4_data;
  input wire [CL2_LINE_W-1:0] vic_take_data;
  input wire [CL2_LINE_W-1:0] dat_rd_line;
  input wire dat_rd_corrected;
  input wire dat_rd_uncorrectable;
  input wire [CL2_SYNDROME_W-1:0] dat_rd_syndrome;

  // SRSP MESSAGE WITH DATA FOR LINE BUFFER B
  input wire srp_lbb_we_p4;
  input wire [CL2_MSHR_W-1:0] srp_lbb_idx_p4;
  output wire lbb_busy_p3;
  output wire lb_uncorr_p4;  // the captured line of the MSHR at P4 had a double-bit error

  // LINE BUFFER PORTS
  output wire pipe_lb_re;
  output wire pipe_lb_rsel;
  output wire [CL2_MSHR_W:0] pipe_lb_raddr;
  output wire pipe_lbb_we;
  output wire [CL2_MSHR_W-1:0] pipe_lbb_waddr;
  output wire [CL2_LINE_W-1:0] pipe_lbb_wdata;

  // DATA ARRAY WRITE DATA IN THE P4 SLOT
  output wire [CL2_LINE_W-1:0] pipe_dat_wdata;

  // ECC EVENT OF A CAPTURE
  output wire pipe_cap_ecc_v;
  output wire pipe_cap_ecc_uncorr;
  output wire [CL2_SYNDROME_W-1:0] pipe_cap_ecc_syndrome;
  output wire [CL2_LA_W-1:0] pipe_cap_ecc_line;

  // VICTIM DATA CAPTURE
  output wire pipe_vic_rd_v;
  output wire [CL2_VICTIM_W-1:0] pipe_vic_rd_idx;

  // LINE BUFFER CAPTURE OF SNOOPING HITS
  // A snooping hit's array read arrives three cycles after P4 from the early
  // read or four from the P4 read. Position d of the queue is due d cycles
  // from now.
  reg [CAP_DEPTH-1:0] cap_v_q;
  reg [CAP_DEPTH-1:0] cap_early_q;
  reg [CL2_MSHR_W-1:0] cap_mshr_q[0:CAP_DEPTH-1];
  reg [CL2_LA_W-1:0] cap_line_q[0:CAP_DEPTH-1];
  reg [CL2_MSHRS-1:0] lb_uncorr_q;
  wire cap_early_p4 = early_p4 && (early_way_p4 == hit_way_p4);
  wire cap_due = cap_v_q[0];
  integer d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_v_q     <= {CAP_DEPTH{1'b0}};
      cap_early_q <= {CAP_DEPTH{1'b0}};
    end else begin
      cap_v_q <= {cap_p4 && !cap_early_p4, cap_v_q[CAP_DEPTH-1:1]} |
          ((cap_p4 && cap_early_p4) ? 4'b0100 : 4'b0000);
      cap_early_q <= {1'b0, cap_early_q[CAP_DEPTH-1:1]} |
          ((cap_p4 && cap_early_p4) ? 4'b0100 : 4'b0000);
    end
  end

  always @(posedge clk) begin
    for (d = 0; d < CAP_DEPTH - 1; d = d + 1) begin
      cap_mshr_q[d] <= cap_mshr_q[d+1];
      cap_line_q[d] <= cap_line_q[d+1];
    end
    cap_mshr_q[CAP_DEPTH-1] <= mshr_p4;
    cap_line_q[CAP_DEPTH-1] <= line_p4;
    if (cap_p4 && cap_early_p4) begin
      cap_mshr_q[CAP_DEPTH-2] <= mshr_p4;
      cap_line_q[CAP_DEPTH-2] <= line_p4;
    end
  end

  // CAPTURE WRITE, FIVE CYCLES AFTER P4
  // Every capture writes line buffer B five cycles after its P4, and a merge
  // result writes it six cycles after the P4 of its operation. Two reads
  // never issue in adjacent cycles, so the two writes never meet and a read
  // may follow a merge-path operation in the next read window. The line
  // stays in the read register until then, because the operation issued
  // right after the snooping hit reads nothing and the early read of the one
  // after that is held back while the hit is at P4.
  reg [1:0] cap_wr_v_q;  // position d writes d cycles from now
  reg [1:0] cap_wr_uncorr_q;
  reg [CL2_MSHR_W-1:0] cap_wr_mshr_q[0:1];
  reg [CL2_LA_W-1:0] cap_wr_line_q[0:1];
  wire cap_wr_late = cap_due && cap_early_q[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_wr_v_q <= 2'b00;
    end else begin
      cap_wr_v_q[1] <= cap_wr_late;
      cap_wr_v_q[0] <= cap_wr_v_q[1] || (cap_due && !cap_early_q[0]);
    end
  end

  always @(posedge clk) begin
    cap_wr_mshr_q[1]   <= cap_mshr_q[0];
    cap_wr_line_q[1]   <= cap_line_q[0];
    cap_wr_uncorr_q[1] <= dat_rd_uncorrectable;
    if (cap_wr_v_q[1]) begin
      cap_wr_mshr_q[0]   <= cap_wr_mshr_q[1];
      cap_wr_line_q[0]   <= cap_wr_line_q[1];
      cap_wr_uncorr_q[0] <= cap_wr_uncorr_q[1];
    end else begin
      cap_wr_mshr_q[0]   <= cap_mshr_q[0];
      cap_wr_line_q[0]   <= cap_line_q[0];
      cap_wr_uncorr_q[0] <= dat_rd_uncorrectable;
    end
  end

  // An SRSP message writing in that cycle keeps the port, and the capture is
  // written from a copy of the line in the next, six cycles after P4, which
  // neither a merge result nor another capture can take. Retrying the
  // message instead made maintenance under load markedly slower.
  reg                   cap_hold_v_q;
  reg                   cap_hold_uncorr_q;
  reg  [CL2_MSHR_W-1:0] cap_hold_mshr_q;
  reg  [CL2_LINE_W-1:0] cap_hold_line_q;
  wire                  cap_yield = cap_wr_v_q[0] && srp_lbb_we_p4;
  wire                  cap_write_now = cap_wr_v_q[0] && !srp_lbb_we_p4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_hold_v_q <= 1'b0;
    end else begin
      cap_hold_v_q <= cap_yield;
    end
  end

  always @(posedge clk) begin
    if (cap_yield) begin
      cap_hold_uncorr_q <= cap_wr_uncorr_q[0];
      cap_hold_mshr_q   <= cap_wr_mshr_q[0];
      cap_hold_line_q   <= dat_rd_line;
    end
  end

  wire                  cap_write = cap_write_now || cap_hold_v_q;
  wire [CL2_MSHR_W-1:0] cap_write_mshr = cap_hold_v_q ? cap_hold_mshr_q : cap_wr_mshr_q[0];
  wire                  cap_write_uncorr = cap_hold_v_q ? cap_hold_uncorr_q : cap_wr_uncorr_q[0];
  wire [CL2_LINE_W-1:0] cap_write_line = cap_hold_v_q ? cap_hold_line_q : dat_rd_line;

  // Line buffer B is busy for an SRSP message at P3 when a capture result
  // falls in its P4, when a capture due now may yield its write to that
  // cycle, when a capture for its line is still to be written, or when the
  // request at P4 on its line may start one. The yield itself is decided at
  // P4, too late for the retry.
  reg                   cap_line_p3;

  always @(*) begin
    cap_line_p3 = v_p4 && req_p4 && (line_p4 == line_p3);
    for (d = 0; d < CAP_DEPTH; d = d + 1) begin
      if (cap_v_q[d] && (cap_line_q[d] == line_p3)) begin
        cap_line_p3 = 1'b1;
      end
    end
    for (d = 0; d < 2; d = d + 1) begin
      if (cap_wr_v_q[d] && (cap_wr_line_q[d] == line_p3)) begin
        cap_line_p3 = 1'b1;
      end
    end
  end

  assign lbb_busy_p3 = cap_v_q[1] || cap_wr_v_q[0] || cap_line_p3;

  // LINE BUFFER B WRITE
  // One full line per cycle, a capture or an SRSP message.
  assign pipe_lbb_we = cap_write || srp_lbb_we_p4;
  assign pipe_lbb_waddr = cap_write ? cap_write_mshr : srp_lbb_idx_p4;
  assign pipe_lbb_wdata = cap_write ? cap_write_line : wb_p4_data;

  assign pipe_cap_ecc_v = cap_due && (dat_rd_corrected || dat_rd_uncorrectable);
  assign pipe_cap_ecc_uncorr = dat_rd_uncorrectable;
  assign pipe_cap_ecc_syndrome = dat_rd_syndrome;
  assign pipe_cap_ecc_line = cap_line_q[0];

  // DOUBLE-BIT ERRORS OF CAPTURED LINES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lb_uncorr_q <= {CL2_MSHRS{1'b0}};
    end else begin
      if (srp_lbb_we_p4) begin
        lb_uncorr_q[srp_lbb_idx_p4] <= 1'b0;
      end
      if (cap_write) begin
        lb_uncorr_q[cap_write_mshr] <= cap_write_uncorr;
      end
    end
  end

  assign lb_uncorr_p4 = lb_uncorr_q[mshr_p4];

  // INSTALL LINE BUFFER READS
  // Half 0 is read in P1 and held, half 1 is read in P2, so both are at hand
  // for the array write in P4.
  reg [CL2_BEAT_W-1:0] lb_half0_p4;

  assign pipe_lb_re    = (v_p1 && inst_p1) || (v_p2 && inst_p2);
  assign pipe_lb_rsel  = (v_p1 && inst_p1) ? lbsel_p1 : lbsel_p2;
  assign pipe_lb_raddr = (v_p1 && inst_p1) ? {mshr_p1, 1'b0} : {mshr_p2, 1'b1};

  always @(posedge clk) begin
    lb_half0_p4 <= lbsel_p3 ? lbb_rdata : lba_rdata;
  end

  wire [CL2_BEAT_W-1:0] lb_half1_p4 = lbsel_p4 ? lbb_rdata : lba_rdata;

  // DATA ARRAY WRITE DATA IN THE P4 SLOT
  assign pipe_dat_wdata = !in_p4 ? wb_p4_data : vsrc_p4 ? vic_take_data :
      {lb_half1_p4, lb_half0_p4};

  // VICTIM DATA CAPTURE, ALIGNED WITH THE ARRAY READ
  reg [3:0] vrd_v_q;
  reg [CL2_VICTIM_W-1:0] vrd_idx_q[0:3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vrd_v_q <= 4'd0;
    end else begin
      vrd_v_q <= {vrd_v_q[2:0], vic_read_p4};
    end
  end

  always @(posedge clk) begin
    vrd_idx_q[0] <= vic_free_idx;
    vrd_idx_q[1] <= vrd_idx_q[0];
    vrd_idx_q[2] <= vrd_idx_q[1];
    vrd_idx_q[3] <= vrd_idx_q[2];
  end

  assign pipe_vic_rd_v   = vrd_v_q[3];
  assign pipe_vic_rd_idx = vrd_idx_q[3];

endmodule
