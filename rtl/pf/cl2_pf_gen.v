// Prefetch line generator of one core: windows become jobs, one line per cycle.
module cl2_pf_gen #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512
) (
    clk,
    rst_n,
    core_on,
    trn_win_valid,
    trn_win_page,
    trn_win_offset,
    trn_win_step,
    trn_win_first,
    trn_win_next,
    trn_win_count,
    trn_win_contig,
    gen_valid,
    gen_line,
    gen_bank,
    gen_take,
    gen_jobs
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, each unit uses a few
  /* verilator lint_off UNUSEDSIGNAL */  // hash helpers read only some address bits
  `include "cl2_defs.vh"
  `include "cl2_geom.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LA_W = CL2_LA_W;
  localparam integer OFF_W = 6;  // line within a 4 KiB page
  localparam integer PAGE_W = LA_W - OFF_W;
  localparam integer STRIDE_W = OFF_W + 1;
  localparam integer COVER_W = 5;
  localparam integer PROD_W = 12;  // offset plus stride times step, signed
  localparam integer NEXT_W = OFF_W + 2;  // offset plus stride, signed
  localparam integer COUNT_W = 5;
  localparam integer JOBS = 2;
  localparam [COUNT_W:0] COUNT_MAX = 6'd31;

  input wire clk;
  input wire rst_n;
  input wire core_on;

  // WINDOW
  input wire trn_win_valid;
  input wire [PAGE_W-1:0] trn_win_page;
  input wire [OFF_W-1:0] trn_win_offset;
  input wire [STRIDE_W-1:0] trn_win_step;
  input wire [COVER_W-1:0] trn_win_first;
  input wire [COVER_W-1:0] trn_win_next;
  input wire [COVER_W-1:0] trn_win_count;
  input wire trn_win_contig;

  // LINE TOWARD THE BANKS
  output wire gen_valid;
  output wire [LA_W-1:0] gen_line;
  output wire [CL2_BANK_ID_W-1:0] gen_bank;
  input wire gen_take;
  output wire [JOBS-1:0] gen_jobs;

  // T5 LINE ARITHMETIC
  wire signed [PROD_W-1:0] start_t5;
  wire signed [PROD_W-1:0] follow_t5;
  wire start_ok_t5;

  // T6 CANDIDATE JOB
  reg cand_valid_t6;
  reg [PAGE_W-1:0] cand_page_t6;
  reg [OFF_W-1:0] cand_start_t6;
  reg [STRIDE_W-1:0] cand_step_t6;
  reg [COUNT_W-1:0] cand_count_t6;
  reg [OFF_W-1:0] cand_follow_t6;
  reg cand_follow_ok_t6;
  reg cand_contig_t6;
  wire [CL2_BANK_ID_W-1:0] cand_bank_t6;

  // JOBS, SLOT 0 IS THE HEAD
  reg [JOBS-1:0] job_valid;
  reg [JOBS*PAGE_W-1:0] job_page;
  reg [JOBS*OFF_W-1:0] job_off;  // next line to send
  reg [JOBS*STRIDE_W-1:0] job_step;
  reg [JOBS*COUNT_W-1:0] job_count;  // lines left
  reg [JOBS*OFF_W-1:0] job_follow;  // line after the last one
  reg [JOBS-1:0] job_follow_ok;
  reg [JOBS*CL2_BANK_ID_W-1:0] job_bank;

  // HEAD STEP AND MERGE
  wire [NEXT_W-1:0] head_next;
  wire head_next_ok;
  wire [COUNT_W-1:0] head_left;
  wire head_done;
  wire [CL2_BANK_ID_W-1:0] head_next_bank;
  reg [JOBS-1:0] merge_hit;
  reg [JOBS-1:0] merge;
  reg [JOBS*COUNT_W-1:0] left;
  reg [COUNT_W:0] sum;
  wire push;
  wire alive0;
  wire alive1;

  // UPDATED SLOTS AND THE NEW JOB
  reg [OFF_W-1:0] upd0_off;
  reg [CL2_BANK_ID_W-1:0] upd0_bank;
  reg [JOBS*COUNT_W-1:0] upd_count;
  reg [JOBS*OFF_W-1:0] upd_follow;
  reg [JOBS-1:0] upd_follow_ok;


  // T5 LINE ARITHMETIC
  // Start and follow are the window's first line and the line after its
  // last, as offsets in the page of the triggering miss.
  assign start_t5 = $signed(
      {{(PROD_W - OFF_W) {1'b0}}, trn_win_offset}
  ) + $signed(
      trn_win_step
  ) * $signed(
      {1'b0, trn_win_first}
  );
  assign follow_t5 = $signed(
      {{(PROD_W - OFF_W) {1'b0}}, trn_win_offset}
  ) + $signed(
      trn_win_step
  ) * $signed(
      {1'b0, trn_win_next}
  );
  assign start_ok_t5 = start_t5[PROD_W-1:OFF_W] == {(PROD_W - OFF_W) {1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_t6 <= 1'b0;
    end else begin
      cand_valid_t6 <= core_on && trn_win_valid && start_ok_t5;
    end
  end

  always @(posedge clk) begin
    cand_page_t6      <= trn_win_page;
    cand_start_t6     <= start_t5[OFF_W-1:0];
    cand_step_t6      <= trn_win_step;
    cand_count_t6     <= trn_win_count;
    cand_follow_t6    <= follow_t5[OFF_W-1:0];
    cand_follow_ok_t6 <= follow_t5[PROD_W-1:OFF_W] == {(PROD_W - OFF_W) {1'b0}};
    cand_contig_t6    <= trn_win_contig;
  end

  assign cand_bank_t6 = cl2_bank_of({cand_page_t6, cand_start_t6});

  // HEAD STEP
  // A job ends after its last line or at the page boundary.
  assign head_next = {2'b00, job_off[0+:OFF_W]} + {job_step[STRIDE_W-1], job_step[0+:STRIDE_W]};
  assign head_next_ok = head_next[NEXT_W-1:OFF_W] == 2'b00;
  assign head_left = job_count[0+:COUNT_W] - {{(COUNT_W - 1) {1'b0}}, gen_take};
  assign head_done = gen_take && (head_left == {COUNT_W{1'b0}} || !head_next_ok);
  assign head_next_bank = cl2_bank_of({job_page[0+:PAGE_W], head_next[OFF_W-1:0]});

  // MERGE
  // A window that continues a queued job of the same page and stride is
  // added to it, the youngest such job first.
  always @(*) begin : merge_check
    integer j;

    left[0+:COUNT_W] = head_left;
    left[COUNT_W+:COUNT_W] = job_count[COUNT_W+:COUNT_W];
    for (j = 0; j < JOBS; j = j + 1) begin
      sum = {1'b0, left[j*COUNT_W+:COUNT_W]} + {1'b0, cand_count_t6};
      merge_hit[j] = cand_valid_t6 && cand_contig_t6 && job_valid[j] && job_follow_ok[j]
          && job_page[j*PAGE_W+:PAGE_W] == cand_page_t6
          && job_step[j*STRIDE_W+:STRIDE_W] == cand_step_t6
          && job_follow[j*OFF_W+:OFF_W] == cand_start_t6 && sum <= COUNT_MAX;
    end
    merge[1] = merge_hit[1];
    merge[0] = merge_hit[0] && !merge_hit[1];
  end

  assign push   = cand_valid_t6 && merge == {JOBS{1'b0}};
  assign alive0 = job_valid[0] && (!head_done || merge[0]);
  assign alive1 = job_valid[1];

  // UPDATED SLOTS
  always @(*) begin : slot_update
    integer j;

    upd0_off  = gen_take ? head_next[OFF_W-1:0] : job_off[0+:OFF_W];
    upd0_bank = gen_take ? head_next_bank : job_bank[0+:CL2_BANK_ID_W];
    for (j = 0; j < JOBS; j = j + 1) begin
      upd_count[j*COUNT_W+:COUNT_W] = left[j*COUNT_W+:COUNT_W];
      upd_follow[j*OFF_W+:OFF_W] = job_follow[j*OFF_W+:OFF_W];
      upd_follow_ok[j] = job_follow_ok[j];
      if (merge[j]) begin
        upd_count[j*COUNT_W+:COUNT_W] = left[j*COUNT_W+:COUNT_W] + cand_count_t6;
        upd_follow[j*OFF_W+:OFF_W] = cand_follow_t6;
        upd_follow_ok[j] = cand_follow_ok_t6;
      end
    end
  end

  // SLOT SHIFT
  // A job behind a finished head moves up. A new job that finds both
  // slots busy is dropped.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid <= {JOBS{1'b0}};
    end else if (!core_on) begin
      job_valid <= {JOBS{1'b0}};
    end else if (alive0) begin
      job_valid <= {alive1 || push, 1'b1};
    end else begin
      job_valid <= {alive1 && push, alive1 || push};
    end
  end

  always @(posedge clk) begin
    if (alive0) begin
      job_off[0+:OFF_W]          <= upd0_off;
      job_bank[0+:CL2_BANK_ID_W] <= upd0_bank;
      job_count[0+:COUNT_W]      <= upd_count[0+:COUNT_W];
      job_follow[0+:OFF_W]       <= upd_follow[0+:OFF_W];
      job_follow_ok[0]           <= upd_follow_ok[0];
    end else if (alive1) begin
      job_page[0+:PAGE_W]        <= job_page[PAGE_W+:PAGE_W];
      job_off[0+:OFF_W]          <= job_off[OFF_W+:OFF_W];
      job_step[0+:STRIDE_W]      <= job_step[STRIDE_W+:STRIDE_W];
      job_count[0+:COUNT_W]      <= upd_count[COUNT_W+:COUNT_W];
      job_follow[0+:OFF_W]       <= upd_follow[OFF_W+:OFF_W];
      job_follow_ok[0]           <= upd_follow_ok[1];
      job_bank[0+:CL2_BANK_ID_W] <= job_bank[CL2_BANK_ID_W+:CL2_BANK_ID_W];
    end else begin
      job_page[0+:PAGE_W]        <= cand_page_t6;
      job_off[0+:OFF_W]          <= cand_start_t6;
      job_step[0+:STRIDE_W]      <= cand_step_t6;
      job_count[0+:COUNT_W]      <= cand_count_t6;
      job_follow[0+:OFF_W]       <= cand_follow_t6;
      job_follow_ok[0]           <= cand_follow_ok_t6;
      job_bank[0+:CL2_BANK_ID_W] <= cand_bank_t6;
    end

    if (alive0 && alive1) begin
      job_count[COUNT_W+:COUNT_W] <= upd_count[COUNT_W+:COUNT_W];
      job_follow[OFF_W+:OFF_W]    <= upd_follow[OFF_W+:OFF_W];
      job_follow_ok[1]            <= upd_follow_ok[1];
    end else begin
      job_page[PAGE_W+:PAGE_W]               <= cand_page_t6;
      job_off[OFF_W+:OFF_W]                  <= cand_start_t6;
      job_step[STRIDE_W+:STRIDE_W]           <= cand_step_t6;
      job_count[COUNT_W+:COUNT_W]            <= cand_count_t6;
      job_follow[OFF_W+:OFF_W]               <= cand_follow_t6;
      job_follow_ok[1]                       <= cand_follow_ok_t6;
      job_bank[CL2_BANK_ID_W+:CL2_BANK_ID_W] <= cand_bank_t6;
    end
  end

  assign gen_valid = job_valid[0];
  assign gen_line  = {job_page[0+:PAGE_W], job_off[0+:OFF_W]};
  assign gen_bank  = job_bank[0+:CL2_BANK_ID_W];
  assign gen_jobs  = job_valid;

endmodule
