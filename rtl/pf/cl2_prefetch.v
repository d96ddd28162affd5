// Per-core stride and stream prefetcher, request source 9 of the crossbar.
module cl2_prefetch #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512
) (
    clk,
    rst_n,
    ctl_init_done,
    ctl_pf_enable,
    ctl_pf_degree,
    ctl_pf_distance,
    ctl_pf_threshold,
    bank_miss_valid,
    bank_miss_core,
    bank_miss_line,
    bank_mshr_used,
    pf_req_valid,
    pf_req_opcode,
    pf_req_addr,
    pf_req_core,
    xbar_pf_grant
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, each unit uses a few
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NCORE = CL2_NCORE;
  localparam integer CORE_W = CL2_CORE_W;
  localparam integer LA_W = CL2_LA_W;
  localparam integer PA_W = CL2_PA_W;
  localparam integer BANK_ID_W = CL2_BANK_ID_W;
  localparam integer USED_W = CL2_MSHR_W + 1;
  localparam integer DEGREE_W = 3;
  localparam integer DISTANCE_W = 4;
  localparam integer OFF_W = 6;
  localparam integer PAGE_W = LA_W - OFF_W;
  localparam integer STRIDE_W = OFF_W + 1;
  localparam integer COVER_W = 5;
  localparam integer INQ_CNT_W = 3;
  localparam integer JOBS = 2;
  localparam integer QUEUE_CNT_W = 2;

  input wire clk;
  input wire rst_n;

  // REGISTERS
  input wire ctl_init_done;
  input wire [NCORE-1:0] ctl_pf_enable;
  input wire [NCORE*DEGREE_W-1:0] ctl_pf_degree;
  input wire [NCORE*DISTANCE_W-1:0] ctl_pf_distance;
  input wire [USED_W-1:0] ctl_pf_threshold;

  // DEMAND MISSES AND MSHR COUNTS FROM THE BANKS
  input wire [BANKS-1:0] bank_miss_valid;
  input wire [BANKS*CORE_W-1:0] bank_miss_core;
  input wire [BANKS*LA_W-1:0] bank_miss_line;
  input wire [BANKS*USED_W-1:0] bank_mshr_used;

  // REQUEST HEADS TO THE CROSSBAR
  output wire [BANKS-1:0] pf_req_valid;
  output wire [BANKS*CL2_BOP_W-1:0] pf_req_opcode;
  output wire [BANKS*PA_W-1:0] pf_req_addr;
  output wire [BANKS*CORE_W-1:0] pf_req_core;
  input wire [BANKS-1:0] xbar_pf_grant;

  // T1 MISS REGISTERS
  reg [BANKS-1:0] miss_valid_t1;
  reg [BANKS*CORE_W-1:0] miss_core_t1;
  reg [BANKS*LA_W-1:0] miss_line_t1;
  reg [NCORE*BANKS-1:0] miss_mine_t1;  // [c*BANKS+b] miss of bank b belongs to core c
  wire [NCORE-1:0] core_on;

  // WINDOWS
  wire [NCORE-1:0] trn_win_valid;
  wire [NCORE*PAGE_W-1:0] trn_win_page;
  wire [NCORE*OFF_W-1:0] trn_win_offset;
  wire [NCORE*STRIDE_W-1:0] trn_win_step;
  wire [NCORE*COVER_W-1:0] trn_win_first;
  wire [NCORE*COVER_W-1:0] trn_win_next;
  wire [NCORE*COVER_W-1:0] trn_win_count;
  wire [NCORE-1:0] trn_win_contig;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  wire [NCORE*INQ_CNT_W-1:0] trn_queue_count;
  wire [NCORE*JOBS-1:0] gen_jobs;
  wire [BANKS*QUEUE_CNT_W-1:0] iss_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // GENERATED LINES
  wire [NCORE-1:0] gen_valid;
  wire [NCORE*LA_W-1:0] gen_line;
  wire [NCORE*BANK_ID_W-1:0] gen_bank;
  reg [NCORE-1:0] gen_take;
  reg [BANKS*NCORE-1:0] gen_valid_bank;  // [b*NCORE+c] line of core c is for bank b
  wire [BANKS*NCORE-1:0] iss_take;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  wire [BANKS-1:0] iss_queued;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar gc;
  genvar gb;


  // T1 MISS REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_valid_t1 <= {BANKS{1'b0}};
    end else begin
      miss_valid_t1 <= ctl_init_done ? bank_miss_valid : {BANKS{1'b0}};
    end
  end

  always @(posedge clk) begin
    miss_core_t1 <= bank_miss_core;
    miss_line_t1 <= bank_miss_line;
  end

  always @(*) begin : miss_owner
    integer c;
    integer b;

    for (c = 0; c < NCORE; c = c + 1) begin
      for (b = 0; b < BANKS; b = b + 1) begin
        miss_mine_t1[c*BANKS+b] = miss_valid_t1[b]
            && miss_core_t1[b*CORE_W+:CORE_W] == c[CORE_W-1:0];
      end
    end
  end

  assign core_on = ctl_init_done ? ctl_pf_enable : {NCORE{1'b0}};

  // TRAINING AND GENERATION PER CORE
  generate
    for (gc = 0; gc < NCORE; gc = gc + 1) begin : g_core
      cl2_pf_train #(
          .BANKS(BANKS)
      ) u_train (
          .clk            (clk),
          .rst_n          (rst_n),
          .core_on        (core_on[gc]),
          .ctl_pf_degree  (ctl_pf_degree[gc*DEGREE_W+:DEGREE_W]),
          .ctl_pf_distance(ctl_pf_distance[gc*DISTANCE_W+:DISTANCE_W]),
          .miss_valid_t1  (miss_mine_t1[gc*BANKS+:BANKS]),
          .miss_line_t1   (miss_line_t1),
          .trn_win_valid  (trn_win_valid[gc]),
          .trn_win_page   (trn_win_page[gc*PAGE_W+:PAGE_W]),
          .trn_win_offset (trn_win_offset[gc*OFF_W+:OFF_W]),
          .trn_win_step   (trn_win_step[gc*STRIDE_W+:STRIDE_W]),
          .trn_win_first  (trn_win_first[gc*COVER_W+:COVER_W]),
          .trn_win_next   (trn_win_next[gc*COVER_W+:COVER_W]),
          .trn_win_count  (trn_win_count[gc*COVER_W+:COVER_W]),
          .trn_win_contig (trn_win_contig[gc]),
          .trn_queue_count(trn_queue_count[gc*INQ_CNT_W+:INQ_CNT_W])
      );

      cl2_pf_gen #(
          .BANKS(BANKS),
          .SETS (SETS)
      ) u_gen (
          .clk           (clk),
          .rst_n         (rst_n),
          .core_on       (core_on[gc]),
          .trn_win_valid (trn_win_valid[gc]),
          .trn_win_page  (trn_win_page[gc*PAGE_W+:PAGE_W]),
          .trn_win_offset(trn_win_offset[gc*OFF_W+:OFF_W]),
          .trn_win_step  (trn_win_step[gc*STRIDE_W+:STRIDE_W]),
          .trn_win_first (trn_win_first[gc*COVER_W+:COVER_W]),
          .trn_win_next  (trn_win_next[gc*COVER_W+:COVER_W]),
          .trn_win_count (trn_win_count[gc*COVER_W+:COVER_W]),
          .trn_win_contig(trn_win_contig[gc]),
          .gen_valid     (gen_valid[gc]),
          .gen_line      (gen_line[gc*LA_W+:LA_W]),
          .gen_bank      (gen_bank[gc*BANK_ID_W+:BANK_ID_W]),
          .gen_take      (gen_take[gc]),
          .gen_jobs      (gen_jobs[gc*JOBS+:JOBS])
      );
    end
  endgenerate

  // LINES BY BANK
  always @(*) begin : line_route
    integer c;
    integer b;

    gen_take = {NCORE{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      for (c = 0; c < NCORE; c = c + 1) begin
        gen_valid_bank[b*NCORE+c] = gen_valid[c]
            && gen_bank[c*BANK_ID_W+:BANK_ID_W] == b[BANK_ID_W-1:0];
        gen_take[c] = gen_take[c] || iss_take[b*NCORE+c];
      end
    end
  end

  // ISSUE PER BANK
  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_bank
      cl2_pf_issue #(
          .NCORE(NCORE)
      ) u_issue (
          .clk             (clk),
          .rst_n           (rst_n),
          .ctl_init_done   (ctl_init_done),
          .ctl_pf_threshold(ctl_pf_threshold),
          .bank_mshr_used  (bank_mshr_used[gb*USED_W+:USED_W]),
          .gen_valid       (gen_valid_bank[gb*NCORE+:NCORE]),
          .gen_line        (gen_line),
          .iss_take        (iss_take[gb*NCORE+:NCORE]),
          .pf_req_valid    (pf_req_valid[gb]),
          .pf_req_opcode   (pf_req_opcode[gb*CL2_BOP_W+:CL2_BOP_W]),
          .pf_req_addr     (pf_req_addr[gb*PA_W+:PA_W]),
          .pf_req_core     (pf_req_core[gb*CORE_W+:CORE_W]),
          .xbar_pf_grant   (xbar_pf_grant[gb]),
          .iss_queued      (iss_queued[gb]),
          .iss_count       (iss_count[gb*QUEUE_CNT_W+:QUEUE_CNT_W])
      );
    end
  endgenerate

endmodule
