// Victim buffer holding evicted lines through back-invalidation and writeback.
module cl2_victim #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512
) (
    clk,
    rst_n,
    pipe_p4_vic_alloc,
    pipe_p4_vic_idx,
    pipe_p4_vic_line,
    pipe_p4_vic_holders,
    pipe_p4_vic_dirty,
    pipe_p4_vic_upd,
    pipe_p4_vic_upd_idx,
    pipe_p4_vic_upd_data,
    wb_p4_data,
    pipe_vic_rd_v,
    pipe_vic_rd_idx,
    pipe_p4_vic_claim,
    pipe_p4_vic_claim_idx,
    pipe_p4_vic_drop,
    pipe_p4_vic_drop_idx,
    xbar_req_valid,
    arb_pick_valid,
    arb_pick_install,
    mshr_rd_vsrc,
    mshr_rd_victim,
    pipe_p3_take_idx,
    vic_takeable,
    vic_take_data,
    vic_take_poison,
    dat_rd_valid,
    dat_rd_line,
    dat_rd_uncorrectable,
    dat_rd_corrected,
    dat_rd_syndrome,
    snp_done_v,
    snp_done_idx,
    vic_line_flat,
    vic_valid,
    vic_any_free,
    vic_free_idx,
    vic_retire,
    bank_aw_valid,
    bank_aw_line,
    axm_aw_ready,
    bank_w_valid,
    bank_w_data,
    bank_w_last,
    axm_w_ready,
    vic_ecc_v,
    vic_ecc_uncorr,
    vic_ecc_syndrome,
    vic_ecc_line,
    vic_ram_ecc_v,
    vic_ram_ecc_uncorr,
    vic_ram_ecc_syndrome,
    vic_ram_ecc_line,
    vic_ram_ecc_idx
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  /* verilator lint_off UNUSEDSIGNAL */  // the bank hash ignores bank bits above the bank count
  `include "cl2_defs.vh"
  `include "cl2_geom.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  // PORTS
  input wire clk;
  input wire rst_n;

  // ALLOCATION AND UPDATES FROM P4
  input wire pipe_p4_vic_alloc;
  input wire [CL2_VICTIM_W-1:0] pipe_p4_vic_idx;
  input wire [CL2_LA_W-1:0] pipe_p4_vic_line;
  input wire [CL2_NCORE-1:0] pipe_p4_vic_holders;
  input wire pipe_p4_vic_dirty;
  input wire pipe_p4_vic_upd;
  input wire [CL2_VICTIM_W-1:0] pipe_p4_vic_upd_idx;
  input wire pipe_p4_vic_upd_data;
  input wire [CL2_LINE_W-1:0] wb_p4_data;

  // ARRAY READ OF THE VICTIM
  input wire pipe_vic_rd_v;
  input wire [CL2_VICTIM_W-1:0] pipe_vic_rd_idx;

  // DATA HANDED TO A MISS OF THE SAME LINE
  input wire pipe_p4_vic_claim;
  input wire [CL2_VICTIM_W-1:0] pipe_p4_vic_claim_idx;
  input wire pipe_p4_vic_drop;
  input wire [CL2_VICTIM_W-1:0] pipe_p4_vic_drop_idx;
  input wire xbar_req_valid;
  input wire arb_pick_valid;
  input wire arb_pick_install;
  input wire mshr_rd_vsrc;  // the MSHR at P0 installs a taken line
  input wire [CL2_VICTIM_W-1:0] mshr_rd_victim;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CL2_VICTIM_W-1:0] pipe_p3_take_idx;  // for the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [CL2_VICTIMS-1:0] vic_takeable;
  output reg [CL2_LINE_W-1:0] vic_take_data;  // the entry of P3, registered
  output reg [CL2_WORDS-1:0] vic_take_poison;  // its uncorrectable words, in the P4 cycle only
  input wire dat_rd_valid;
  input wire [CL2_LINE_W-1:0] dat_rd_line;
  input wire dat_rd_uncorrectable;
  input wire dat_rd_corrected;
  input wire [CL2_SYNDROME_W-1:0] dat_rd_syndrome;

  // BACK-INVALIDATION DONE
  input wire snp_done_v;
  input wire [CL2_STAG_IDX_W-1:0] snp_done_idx;

  // STATE
  output wire [CL2_VICTIMS*CL2_LA_W-1:0] vic_line_flat;
  output wire [CL2_VICTIMS-1:0] vic_valid;
  output wire vic_any_free;
  output reg [CL2_VICTIM_W-1:0] vic_free_idx;
  output wire vic_retire;

  // WRITEBACK
  output wire bank_aw_valid;
  output wire [CL2_LA_W-1:0] bank_aw_line;
  input wire axm_aw_ready;
  output wire bank_w_valid;
  output wire [CL2_BEAT_W-1:0] bank_w_data;
  output wire bank_w_last;
  input wire axm_w_ready;

  // ECC EVENTS ON ARRAY READS OF A VICTIM
  output wire vic_ecc_v;
  output wire vic_ecc_uncorr;
  output wire [CL2_SYNDROME_W-1:0] vic_ecc_syndrome;
  output wire [CL2_LA_W-1:0] vic_ecc_line;

  // ECC EVENTS ON READS OF THE VICTIM RAMS
  output wire vic_ram_ecc_v;
  output wire vic_ram_ecc_uncorr;
  output reg [CL2_SYNDROME_W-1:0] vic_ram_ecc_syndrome;
  output wire [CL2_LA_W-1:0] vic_ram_ecc_line;
  output wire [CL2_VICTIM_W-1:0] vic_ram_ecc_idx;

  localparam integer WORD_W = 64;
  localparam integer CHECK_W = CL2_SYNDROME_W;
  localparam integer WORDS = CL2_LINE_W / WORD_W;
  localparam integer STORED_W = CL2_LINE_W + CL2_ECC_W;

  // ENTRY STATE
  reg [CL2_VICTIMS-1:0] valid_q;
  reg [CL2_VICTIMS-1:0] bi_done_q;
  reg [CL2_VICTIMS-1:0] dirty_q;
  reg [CL2_VICTIMS-1:0] data_v_q;
  reg [CL2_VICTIMS-1:0] newer_q;  // data came from an L1 after the array read
  reg [CL2_VICTIMS-1:0] writing_q;
  reg [CL2_VICTIMS-1:0] claim_q;  // data promised to a miss, no memory write
  reg [CL2_VICTIMS-1:0] bad_q;  // uncorrectable array read, never handed over
  reg [   CL2_LA_W-1:0] line_q   [0:CL2_VICTIMS-1];

  integer i;

  always @(*) begin
    vic_free_idx = {CL2_VICTIM_W{1'b0}};
    for (i = CL2_VICTIMS - 1; i >= 0; i = i - 1) begin
      if (!valid_q[i]) begin
        vic_free_idx = i[CL2_VICTIM_W-1:0];
      end
    end
  end

  assign vic_any_free = !(&valid_q);

  // LINE DATA
  // The array copy and the L1 copy of a line have a RAM each, because a
  // capture and an L1 update of two entries can land in the same cycle and
  // each RAM has one write port. newer_q picks the copy. Both are stored
  // with SECDED check bits per 64-bit word, laid out as in the data array.
  wire                    capture = pipe_vic_rd_v && dat_rd_valid;
  wire                    update = pipe_p4_vic_upd && pipe_p4_vic_upd_data;
  wire [   CL2_ECC_W-1:0] capture_check;
  wire [   CL2_ECC_W-1:0] update_check;
  wire [    STORED_W-1:0] array_rdata;
  wire [    STORED_W-1:0] l1_rdata;
  reg                     rd_en;
  reg  [CL2_VICTIM_W-1:0] rd_idx;

  genvar g;
  generate
    for (g = 0; g < WORDS; g = g + 1) begin : g_enc
      cl2_secded_enc u_capture_enc (
          .data (dat_rd_line[g*WORD_W+:WORD_W]),
          .check(capture_check[g*CHECK_W+:CHECK_W])
      );
      cl2_secded_enc u_update_enc (
          .data (wb_p4_data[g*WORD_W+:WORD_W]),
          .check(update_check[g*CHECK_W+:CHECK_W])
      );
    end
  endgenerate

  cl2_ram_1r1w #(
      .DEPTH(CL2_VICTIMS),
      .WIDTH(STORED_W)
  ) u_array_copy (
      .clk  (clk),
      .re   (rd_en),
      .raddr(rd_idx),
      .rdata(array_rdata),
      .we   (capture && !newer_q[pipe_vic_rd_idx]),
      .waddr(pipe_vic_rd_idx),
      .wdata({capture_check, dat_rd_line})
  );

  cl2_ram_1r1w #(
      .DEPTH(CL2_VICTIMS),
      .WIDTH(STORED_W)
  ) u_l1_copy (
      .clk  (clk),
      .re   (rd_en),
      .raddr(rd_idx),
      .rdata(l1_rdata),
      .we   (update),
      .waddr(pipe_p4_vic_upd_idx),
      .wdata({update_check, wb_p4_data})
  );

  // READ PORT
  // The install of a taken line reads at P1 so that its data is corrected
  // and registered for P4, and the writeback engine reads in any other
  // cycle. The copy is chosen when the read is issued. A new request takes
  // P0 from the arbiter pick, as in the pipeline.
  wire                    install_p0 = arb_pick_valid && arb_pick_install && !xbar_req_valid;
  reg                     take_p1_q;
  reg  [CL2_VICTIM_W-1:0] take_idx_p1_q;
  reg  [             1:0] take_rd_q;
  reg  [             1:0] wb_rd_q;
  reg  [             1:0] newer_rd_q;
  wire                    wb_rd;
  wire [CL2_VICTIM_W-1:0] wb_rd_idx;

  always @(*) begin
    rd_en  = take_p1_q || wb_rd;
    rd_idx = take_p1_q ? take_idx_p1_q : wb_rd_idx;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_p1_q <= 1'b0;
      take_rd_q <= 2'b00;
      wb_rd_q   <= 2'b00;
    end else begin
      take_p1_q <= install_p0 && mshr_rd_vsrc;
      take_rd_q <= {take_rd_q[0], take_p1_q};
      wb_rd_q   <= {wb_rd_q[0], wb_rd};
    end
  end

  reg [CL2_VICTIM_W-1:0] rd_idx_q[0:1];

  always @(posedge clk) begin
    take_idx_p1_q <= mshr_rd_victim;
    newer_rd_q    <= {newer_rd_q[0], newer_q[rd_idx]};
    rd_idx_q[0]   <= rd_idx;
    rd_idx_q[1]   <= rd_idx_q[0];
  end

  // CORRECTION
  wire [  STORED_W-1:0] stored = newer_rd_q[1] ? l1_rdata : array_rdata;
  wire [CL2_LINE_W-1:0] corrected;
  wire [     WORDS-1:0] single_err;
  wire [     WORDS-1:0] double_err;
  wire [ CL2_ECC_W-1:0] syndrome;

  generate
    for (g = 0; g < WORDS; g = g + 1) begin : g_dec
      cl2_secded_dec u_dec (
          .data      (stored[g*WORD_W+:WORD_W]),
          .check     (stored[CL2_LINE_W+g*CHECK_W+:CHECK_W]),
          .corrected (corrected[g*WORD_W+:WORD_W]),
          .single_err(single_err[g]),
          .double_err(double_err[g]),
          .syndrome  (syndrome[g*CHECK_W+:CHECK_W])
      );
    end
  endgenerate

  // RAM READ ERRORS
  // The flags leave the decoders late in the read cycle, so they are
  // registered per word before the line summary, as in the data array. An
  // uncorrectable word is passed on as read.
  wire                    ram_read = take_rd_q[1] || wb_rd_q[1];
  reg  [       WORDS-1:0] ram_single_q;
  reg  [       WORDS-1:0] ram_double_q;
  reg  [   CL2_ECC_W-1:0] ram_syndrome_q;
  reg  [CL2_VICTIM_W-1:0] ram_idx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_single_q <= {WORDS{1'b0}};
      ram_double_q <= {WORDS{1'b0}};
    end else begin
      ram_single_q <= ram_read ? single_err : {WORDS{1'b0}};
      ram_double_q <= ram_read ? double_err : {WORDS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (ram_read) begin
      ram_syndrome_q <= syndrome;
      ram_idx_q      <= rd_idx_q[1];
    end
  end

  wire [WORDS-1:0] ram_failing = ram_single_q | ram_double_q;

  always @(*) begin
    vic_ram_ecc_syndrome = {CL2_SYNDROME_W{1'b0}};
    for (i = WORDS - 1; i >= 0; i = i - 1) begin
      if (ram_failing[i]) begin
        vic_ram_ecc_syndrome = ram_syndrome_q[i*CHECK_W+:CHECK_W];
      end
    end
  end

  assign vic_ram_ecc_v      = |ram_failing;
  assign vic_ram_ecc_uncorr = |ram_double_q;
  assign vic_ram_ecc_line   = line_q[ram_idx_q];
  assign vic_ram_ecc_idx    = ram_idx_q;

  // A claimed entry's data no longer changes, so the install reads it early
  // and writes the array at P4 from a register.
  always @(posedge clk) begin
    if (take_rd_q[1]) begin
      vic_take_data <= corrected;
    end
  end

  // An uncorrectable word of a taken line is written into the array with
  // poisoned check bits, so the array keeps reporting it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vic_take_poison <= {CL2_WORDS{1'b0}};
    end else begin
      vic_take_poison <= take_rd_q[1] ? double_err : {CL2_WORDS{1'b0}};
    end
  end

  // WRITEBACK ENGINE
  // The AW of one entry, the RAM read of the next and the W beats of a third
  // overlap, so a bank can write a line every two cycles. An entry's AW goes
  // as soon as it is chosen. Entries whose AW was taken queue in that order,
  // because the AXI master takes W bursts in AW order, and their lines are
  // read into two line registers ahead of the beats.
  localparam integer QCNT_W = CL2_VICTIM_W + 1;

  reg                    aw_v_q;
  reg [CL2_VICTIM_W-1:0] aw_idx_q;
  reg [CL2_VICTIM_W-1:0] queue_idx_q                                        [0:CL2_VICTIMS-1];
  reg [CL2_VICTIM_W-1:0] queue_head_q;  // next to retire
  reg [CL2_VICTIM_W-1:0] queue_read_q;  // next to read
  reg [CL2_VICTIM_W-1:0] queue_tail_q;
  reg [      QCNT_W-1:0] unread_q;
  reg [             1:0] lines_q;  // lines read or in reading, not yet sent
  reg [             1:0] wbuf_v_q;
  reg                    wbuf_wr_q;
  reg                    wbuf_rd_q;
  reg                    beat_q;
  reg [  CL2_LINE_W-1:0] wbuf_q                                             [            0:1];
  reg [ CL2_VICTIMS-1:0] ready_vec;
  reg [ CL2_VICTIMS-1:0] clean_vec;
  reg                    start_v;
  reg [CL2_VICTIM_W-1:0] start_idx;
  reg                    clean_v;
  reg [CL2_VICTIM_W-1:0] clean_idx;

  always @(*) begin
    ready_vec = valid_q & bi_done_q & data_v_q & dirty_q & ~writing_q & ~claim_q &
        ~(pipe_p4_vic_claim ? ({{(CL2_VICTIMS - 1) {1'b0}}, 1'b1} << pipe_p4_vic_claim_idx) :
        {CL2_VICTIMS{1'b0}});
    clean_vec = valid_q & bi_done_q & data_v_q & ~dirty_q;
    start_v = 1'b0;
    start_idx = {CL2_VICTIM_W{1'b0}};
    clean_v = 1'b0;
    clean_idx = {CL2_VICTIM_W{1'b0}};
    for (i = CL2_VICTIMS - 1; i >= 0; i = i - 1) begin
      if (ready_vec[i]) begin
        start_v   = 1'b1;
        start_idx = i[CL2_VICTIM_W-1:0];
      end
      if (clean_vec[i]) begin
        clean_v   = 1'b1;
        clean_idx = i[CL2_VICTIM_W-1:0];
      end
    end
  end

  wire start = start_v && !aw_v_q;
  wire aw_fire = aw_v_q && axm_aw_ready;
  wire w_fire = wbuf_v_q[wbuf_rd_q] && axm_w_ready;
  wire w_last_fire = w_fire && beat_q;

  assign wb_rd     = (unread_q != {QCNT_W{1'b0}}) && (lines_q != 2'd2) && !take_p1_q;
  assign wb_rd_idx = queue_idx_q[queue_read_q];

  // QUEUE CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_v_q       <= 1'b0;
      queue_head_q <= {CL2_VICTIM_W{1'b0}};
      queue_read_q <= {CL2_VICTIM_W{1'b0}};
      queue_tail_q <= {CL2_VICTIM_W{1'b0}};
      unread_q     <= {QCNT_W{1'b0}};
      lines_q      <= 2'd0;
      wbuf_v_q     <= 2'b00;
      wbuf_wr_q    <= 1'b0;
      wbuf_rd_q    <= 1'b0;
      beat_q       <= 1'b0;
    end else begin
      if (start) begin
        aw_v_q <= 1'b1;
      end else if (aw_fire) begin
        aw_v_q <= 1'b0;
      end

      if (aw_fire) begin
        queue_tail_q <= queue_tail_q + 1'b1;
      end
      if (wb_rd) begin
        queue_read_q <= queue_read_q + 1'b1;
      end
      unread_q <= unread_q + {{CL2_VICTIM_W{1'b0}}, aw_fire} - {{CL2_VICTIM_W{1'b0}}, wb_rd};
      lines_q  <= lines_q + {1'b0, wb_rd} - {1'b0, w_last_fire};

      if (wb_rd_q[1]) begin
        wbuf_wr_q <= !wbuf_wr_q;
      end
      if (w_fire) begin
        beat_q <= !beat_q;
      end
      if (w_last_fire) begin
        wbuf_rd_q    <= !wbuf_rd_q;
        queue_head_q <= queue_head_q + 1'b1;
      end
      if (wb_rd_q[1]) begin
        wbuf_v_q[wbuf_wr_q] <= 1'b1;
      end
      if (w_last_fire) begin
        wbuf_v_q[wbuf_rd_q] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      aw_idx_q <= start_idx;
    end
    if (aw_fire) begin
      queue_idx_q[queue_tail_q] <= aw_idx_q;
    end
    if (wb_rd_q[1]) begin
      wbuf_q[wbuf_wr_q] <= corrected;
    end
  end

  wire [CL2_LINE_W-1:0] wbuf_head = wbuf_q[wbuf_rd_q];

  assign bank_aw_valid = aw_v_q;
  assign bank_aw_line  = line_q[aw_idx_q];
  assign bank_w_valid  = wbuf_v_q[wbuf_rd_q];
  assign bank_w_data   = beat_q ? wbuf_head[CL2_LINE_W-1:CL2_BEAT_W] : wbuf_head[CL2_BEAT_W-1:0];
  assign bank_w_last   = beat_q;

  // RETIREMENT
  // A dirty entry frees at its last W beat, a clean one as soon as its
  // back-invalidation is over. One retirement per cycle, dirty first.
  wire                    retire_dirty = w_last_fire;
  wire                    retire_clean = clean_v && !retire_dirty;
  wire [CL2_VICTIM_W-1:0] retire_idx = retire_dirty ? queue_idx_q[queue_head_q] : clean_idx;
  wire                    retire = retire_dirty || retire_clean;

  assign vic_retire = retire || pipe_p4_vic_drop;

  // HAND-OVER
  // Only a dirty entry whose back-invalidation is over and whose write has
  // not started can be handed to a miss. It then leaves at the miss's install.
  assign vic_takeable = valid_q & bi_done_q & data_v_q & dirty_q & ~writing_q & ~claim_q & ~bad_q;

  // ARRAY CAPTURE EVENTS
  assign vic_ecc_v = capture && (dat_rd_uncorrectable || dat_rd_corrected);
  assign vic_ecc_uncorr = dat_rd_uncorrectable;
  assign vic_ecc_syndrome = dat_rd_syndrome;
  assign vic_ecc_line = line_q[pipe_vic_rd_idx];

  // ENTRY UPDATE
  wire vic_snp_done = snp_done_v && snp_done_idx[CL2_MSHR_W];
  wire [CL2_VICTIM_W-1:0] done_vic = snp_done_idx[CL2_VICTIM_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q   <= {CL2_VICTIMS{1'b0}};
      bi_done_q <= {CL2_VICTIMS{1'b0}};
      dirty_q   <= {CL2_VICTIMS{1'b0}};
      data_v_q  <= {CL2_VICTIMS{1'b0}};
      newer_q   <= {CL2_VICTIMS{1'b0}};
      writing_q <= {CL2_VICTIMS{1'b0}};
      claim_q   <= {CL2_VICTIMS{1'b0}};
      bad_q     <= {CL2_VICTIMS{1'b0}};
    end else begin
      if (retire) begin
        valid_q[retire_idx]   <= 1'b0;
        writing_q[retire_idx] <= 1'b0;
      end
      if (pipe_p4_vic_claim) begin
        claim_q[pipe_p4_vic_claim_idx] <= 1'b1;
      end
      if (pipe_p4_vic_drop) begin
        valid_q[pipe_p4_vic_drop_idx] <= 1'b0;
        claim_q[pipe_p4_vic_drop_idx] <= 1'b0;
      end
      if (start) begin
        writing_q[start_idx] <= 1'b1;
      end
      if (vic_snp_done) begin
        bi_done_q[done_vic] <= 1'b1;
      end
      if (capture) begin
        data_v_q[pipe_vic_rd_idx] <= 1'b1;
        if (!newer_q[pipe_vic_rd_idx]) begin
          bad_q[pipe_vic_rd_idx] <= dat_rd_uncorrectable;
        end
      end
      if (update) begin
        dirty_q[pipe_p4_vic_upd_idx] <= 1'b1;
        newer_q[pipe_p4_vic_upd_idx] <= 1'b1;
        bad_q[pipe_p4_vic_upd_idx]   <= 1'b0;
      end
      if (pipe_p4_vic_alloc) begin
        valid_q[pipe_p4_vic_idx]   <= 1'b1;
        bi_done_q[pipe_p4_vic_idx] <= (pipe_p4_vic_holders == {CL2_NCORE{1'b0}});
        dirty_q[pipe_p4_vic_idx]   <= pipe_p4_vic_dirty;
        data_v_q[pipe_p4_vic_idx]  <= 1'b0;
        newer_q[pipe_p4_vic_idx]   <= 1'b0;
        writing_q[pipe_p4_vic_idx] <= 1'b0;
        claim_q[pipe_p4_vic_idx]   <= 1'b0;
        bad_q[pipe_p4_vic_idx]     <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (pipe_p4_vic_alloc) begin
      line_q[pipe_p4_vic_idx] <= pipe_p4_vic_line;
    end
  end

  // STATE OUT
  generate
    for (g = 0; g < CL2_VICTIMS; g = g + 1) begin : g_flat
      assign vic_line_flat[g*CL2_LA_W+:CL2_LA_W] = line_q[g];
    end
  endgenerate

  assign vic_valid = valid_q;

endmodule
