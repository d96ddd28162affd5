// Prefetch training of one core: miss queue, region table and trigger windows.
module cl2_pf_train #(
    parameter integer BANKS = 4
) (
    clk,
    rst_n,
    core_on,
    ctl_pf_degree,
    ctl_pf_distance,
    miss_valid_t1,
    miss_line_t1,
    trn_win_valid,
    trn_win_page,
    trn_win_offset,
    trn_win_step,
    trn_win_first,
    trn_win_next,
    trn_win_count,
    trn_win_contig,
    trn_queue_count
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, each unit uses a few
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LA_W = CL2_LA_W;
  localparam integer OFF_W = 6;  // line within a 4 KiB page
  localparam integer PAGE_W = LA_W - OFF_W;
  localparam integer STRIDE_W = OFF_W + 1;
  localparam integer CONF_W = 2;
  localparam integer COVER_W = 5;
  localparam integer ADV_W = 3;
  localparam integer DEGREE_W = 3;
  localparam integer DISTANCE_W = 4;
  localparam integer ENTRIES = 4;
  localparam integer INQ = 4;
  localparam integer INQ_W = 2;
  localparam integer INQ_CNT_W = 3;
  localparam [INQ_CNT_W-1:0] INQ_DEPTH = INQ[INQ_CNT_W-1:0];
  localparam [STRIDE_W-1:0] STREAM_AHEAD = 7'd4;
  localparam [STRIDE_W-1:0] STREAM_BEHIND = 7'd3;
  localparam [STRIDE_W-1:0] STRIDE_UP = 7'd1;
  localparam [STRIDE_W-1:0] STRIDE_DOWN = 7'h7f;
  localparam [CONF_W-1:0] CONF_MAX = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire core_on;  // init done and the core's enable bit
  input wire [DEGREE_W-1:0] ctl_pf_degree;
  input wire [DISTANCE_W-1:0] ctl_pf_distance;

  // MISSES OF THIS CORE
  input wire [BANKS-1:0] miss_valid_t1;
  input wire [BANKS*LA_W-1:0] miss_line_t1;

  // WINDOW
  output reg trn_win_valid;
  output reg [PAGE_W-1:0] trn_win_page;
  output reg [OFF_W-1:0] trn_win_offset;  // line that triggered
  output reg [STRIDE_W-1:0] trn_win_step;
  output reg [COVER_W-1:0] trn_win_first;  // first step to request
  output reg [COVER_W-1:0] trn_win_next;  // step after the last one
  output reg [COVER_W-1:0] trn_win_count;
  output reg trn_win_contig;  // continues the window before it
  output wire [INQ_CNT_W-1:0] trn_queue_count;

  // MISS QUEUE
  reg [INQ*LA_W-1:0] inq_line;
  reg [INQ_W-1:0] inq_wr;
  reg [INQ_W-1:0] inq_rd;
  reg [INQ_CNT_W-1:0] inq_count;
  reg [INQ_CNT_W-1:0] inq_free;
  reg [INQ_CNT_W-1:0] inq_accept;
  reg [INQ-1:0] inq_we;
  reg [INQ*LA_W-1:0] inq_wdata;
  wire inq_pop;

  // REGION TABLE
  reg [ENTRIES-1:0] entry_valid;
  reg [ENTRIES*PAGE_W-1:0] entry_page;
  reg [ENTRIES*OFF_W-1:0] entry_last;
  reg [ENTRIES*STRIDE_W-1:0] entry_stride;
  reg [ENTRIES*CONF_W-1:0] entry_conf;
  reg [ENTRIES*COVER_W-1:0] entry_cover;  // steps past the last miss already requested
  reg [ENTRIES*ENTRIES-1:0] entry_older;  // [i*ENTRIES+j] entry i used before entry j

  // LOOK-UP
  wire [LA_W-1:0] line_t2;
  wire [PAGE_W-1:0] page_t2;
  reg [ENTRIES-1:0] tag_hit_t2;
  reg [ENTRIES-1:0] hit_t2;
  reg valid_t3;
  reg [LA_W-1:0] line_t3;
  reg [ENTRIES-1:0] hit_t3;

  // UPDATE
  wire [PAGE_W-1:0] page_t3;
  wire [OFF_W-1:0] off_t3;
  wire hit_any_t3;
  wire alloc_t3;
  reg [OFF_W-1:0] last_t3;
  reg [STRIDE_W-1:0] stride_t3;
  reg [CONF_W-1:0] conf_t3;
  reg [COVER_W-1:0] cover_t3;
  reg [ENTRIES-1:0] victim_t3;
  reg [ENTRIES-1:0] target_t3;
  wire [STRIDE_W-1:0] delta_t3;
  wire [STRIDE_W-1:0] delta_mag_t3;
  wire delta_zero_t3;
  wire same_dir_t3;
  wire stride_unit_t3;
  wire stream_t3;
  wire ahead_t3;
  wire behind_t3;
  wire ignore_t3;
  wire advance_t3;
  wire restride_t3;
  wire [CONF_W-1:0] conf_next_t3;
  wire trigger_t3;
  wire [ADV_W-1:0] adv_t3;

  // WINDOW
  reg advance_t4;
  reg trigger_t4;
  reg [ADV_W-1:0] adv_t4;
  reg [COVER_W-1:0] cover_t4;
  reg [PAGE_W-1:0] page_t4;
  reg [OFF_W-1:0] off_t4;
  reg [STRIDE_W-1:0] stride_t4;
  reg [ENTRIES-1:0] entry_t4;
  wire [COVER_W-1:0] distance_t4;
  wire [COVER_W-1:0] degree_t4;
  wire [COVER_W-1:0] end_step_t4;
  wire covered_t4;
  wire [COVER_W-1:0] shifted_t4;
  wire [COVER_W-1:0] first_t4;
  wire [COVER_W-1:0] count_t4;
  wire [COVER_W-1:0] cover_new_t4;
  wire contig_t4;


  // MISS QUEUE
  // The look-up takes the head in every cycle, so a full queue still takes
  // one miss. Misses that do not fit are dropped, higher banks first.
  assign inq_pop = inq_count != {INQ_CNT_W{1'b0}};

  always @(*) begin : queue_push
    integer b;
    integer i;
    reg [INQ_CNT_W-1:0] rank;
    reg [INQ_W-1:0] slot;

    inq_free   = INQ_DEPTH - inq_count + {{(INQ_CNT_W - 1) {1'b0}}, inq_pop};
    inq_accept = {INQ_CNT_W{1'b0}};
    inq_we     = {INQ{1'b0}};
    inq_wdata  = inq_line;
    rank       = {INQ_CNT_W{1'b0}};
    slot       = {INQ_W{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      if (miss_valid_t1[b] && rank < inq_free) begin
        slot = inq_wr + rank[INQ_W-1:0];
        for (i = 0; i < INQ; i = i + 1) begin
          if (slot == i[INQ_W-1:0]) begin
            inq_we[i] = 1'b1;
            inq_wdata[i*LA_W+:LA_W] = miss_line_t1[b*LA_W+:LA_W];
          end
        end
        inq_accept = inq_accept + 1'b1;
      end
      if (miss_valid_t1[b]) begin
        rank = rank + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inq_count <= {INQ_CNT_W{1'b0}};
      inq_wr    <= {INQ_W{1'b0}};
      inq_rd    <= {INQ_W{1'b0}};
    end else if (!core_on) begin
      inq_count <= {INQ_CNT_W{1'b0}};
      inq_wr    <= {INQ_W{1'b0}};
      inq_rd    <= {INQ_W{1'b0}};
    end else begin
      inq_count <= inq_count - {{(INQ_CNT_W - 1) {1'b0}}, inq_pop} + inq_accept;
      inq_wr    <= inq_wr + inq_accept[INQ_W-1:0];
      inq_rd    <= inq_rd + {{(INQ_W - 1) {1'b0}}, inq_pop};
    end
  end

  always @(posedge clk) begin : queue_write
    integer i;

    for (i = 0; i < INQ; i = i + 1) begin
      if (inq_we[i]) begin
        inq_line[i*LA_W+:LA_W] <= inq_wdata[i*LA_W+:LA_W];
      end
    end
  end

  assign trn_queue_count = inq_count;

  // T2 TAG COMPARE
  // The entry written by the miss in T3 is forwarded. A miss to the same
  // page hits that entry, and an entry being reallocated no longer hits
  // under its old page.
  assign line_t2 = inq_line[inq_rd*LA_W+:LA_W];
  assign page_t2 = line_t2[LA_W-1:OFF_W];

  always @(*) begin : tag_compare
    integer e;

    for (e = 0; e < ENTRIES; e = e + 1) begin
      tag_hit_t2[e] = entry_valid[e] && entry_page[e*PAGE_W+:PAGE_W] == page_t2;
    end
    if (valid_t3 && page_t3 == page_t2) begin
      hit_t2 = target_t3;
    end else if (alloc_t3) begin
      hit_t2 = tag_hit_t2 & ~target_t3;
    end else begin
      hit_t2 = tag_hit_t2;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_t3 <= 1'b0;
    end else begin
      valid_t3 <= core_on && inq_pop;
    end
  end

  always @(posedge clk) begin
    line_t3 <= line_t2;
    hit_t3  <= hit_t2;
  end

  // T3 ENTRY READ
  assign page_t3    = line_t3[LA_W-1:OFF_W];
  assign off_t3     = line_t3[OFF_W-1:0];
  assign hit_any_t3 = hit_t3 != {ENTRIES{1'b0}};
  assign alloc_t3   = valid_t3 && !hit_any_t3;

  always @(*) begin : entry_read
    integer e;

    last_t3   = {OFF_W{1'b0}};
    stride_t3 = {STRIDE_W{1'b0}};
    conf_t3   = {CONF_W{1'b0}};
    cover_t3  = {COVER_W{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (hit_t3[e]) begin
        last_t3   = last_t3 | entry_last[e*OFF_W+:OFF_W];
        stride_t3 = stride_t3 | entry_stride[e*STRIDE_W+:STRIDE_W];
        conf_t3   = conf_t3 | entry_conf[e*CONF_W+:CONF_W];
        cover_t3  = cover_t3 | entry_cover[e*COVER_W+:COVER_W];
      end
    end
    // The cover written in T4 this cycle is not in the table yet.
    if (advance_t4 && (entry_t4 & hit_t3) != {ENTRIES{1'b0}}) begin
      cover_t3 = cover_new_t4;
    end
  end

  // VICTIM
  // The lowest invalid entry, else the least recently used one.
  always @(*) begin : victim_pick
    integer e;
    integer j;
    reg oldest;

    victim_t3 = {ENTRIES{1'b0}};
    oldest    = 1'b0;
    if (entry_valid != {ENTRIES{1'b1}}) begin
      for (e = ENTRIES - 1; e >= 0; e = e - 1) begin
        if (!entry_valid[e]) begin
          victim_t3    = {ENTRIES{1'b0}};
          victim_t3[e] = 1'b1;
        end
      end
    end else begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        oldest = 1'b1;
        for (j = 0; j < ENTRIES; j = j + 1) begin
          if (j != e && !entry_older[e*ENTRIES+j]) begin
            oldest = 1'b0;
          end
        end
        victim_t3[e] = oldest;
      end
    end
    target_t3 = hit_any_t3 ? hit_t3 : victim_t3;
  end

  // T3 TRAINING RULE
  assign delta_t3 = {1'b0, off_t3} - {1'b0, last_t3};
  assign delta_mag_t3 = delta_t3[STRIDE_W-1] ? ({STRIDE_W{1'b0}} - delta_t3) : delta_t3;
  assign delta_zero_t3 = delta_t3 == {STRIDE_W{1'b0}};
  assign same_dir_t3 = delta_t3[STRIDE_W-1] == stride_t3[STRIDE_W-1];
  assign stride_unit_t3 = stride_t3 == STRIDE_UP || stride_t3 == STRIDE_DOWN;
  assign stream_t3 = stride_unit_t3 && conf_t3 != {CONF_W{1'b0}};

  // Misses of a stream reach the banks out of order, so a confirmed stream
  // takes a miss up to four lines ahead and ignores one up to three behind.
  assign ahead_t3 = stream_t3 && !delta_zero_t3 && same_dir_t3 && delta_mag_t3 <= STREAM_AHEAD;
  assign behind_t3 = stream_t3 && !delta_zero_t3 && !same_dir_t3 && delta_mag_t3 <= STREAM_BEHIND;
  assign ignore_t3 = delta_zero_t3 || behind_t3;
  assign advance_t3 = !ignore_t3 && (ahead_t3 || delta_t3 == stride_t3);
  assign restride_t3 = !ignore_t3 && !advance_t3;
  assign conf_next_t3 = (conf_t3 == CONF_MAX) ? CONF_MAX : conf_t3 + 1'b1;
  assign trigger_t3 = advance_t3 && (stride_unit_t3 || conf_next_t3[1]);
  assign adv_t3 = stride_unit_t3 ? delta_mag_t3[ADV_W-1:0] : {{(ADV_W - 1) {1'b0}}, 1'b1};

  // T3 TABLE WRITE
  always @(posedge clk or negedge rst_n) begin : table_control
    integer e;
    integer j;

    if (!rst_n) begin
      entry_valid <= {ENTRIES{1'b0}};
      for (e = 0; e < ENTRIES; e = e + 1) begin
        for (j = 0; j < ENTRIES; j = j + 1) begin
          entry_older[e*ENTRIES+j] <= e < j;
        end
      end
    end else if (!core_on) begin
      entry_valid <= {ENTRIES{1'b0}};
    end else if (valid_t3) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (target_t3[e]) begin
          entry_valid[e] <= 1'b1;
          for (j = 0; j < ENTRIES; j = j + 1) begin
            if (j != e) begin
              entry_older[e*ENTRIES+j] <= 1'b0;
              entry_older[j*ENTRIES+e] <= 1'b1;
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin : table_write
    integer e;

    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (valid_t3 && target_t3[e]) begin
        if (alloc_t3) begin
          entry_page[e*PAGE_W+:PAGE_W]       <= page_t3;
          entry_last[e*OFF_W+:OFF_W]         <= off_t3;
          entry_stride[e*STRIDE_W+:STRIDE_W] <= {STRIDE_W{1'b0}};
          entry_conf[e*CONF_W+:CONF_W]       <= {CONF_W{1'b0}};
        end else if (advance_t3) begin
          entry_last[e*OFF_W+:OFF_W]   <= off_t3;
          entry_conf[e*CONF_W+:CONF_W] <= conf_next_t3;
        end else if (restride_t3) begin
          entry_last[e*OFF_W+:OFF_W]         <= off_t3;
          entry_stride[e*STRIDE_W+:STRIDE_W] <= delta_t3;
          entry_conf[e*CONF_W+:CONF_W]       <= {CONF_W{1'b0}};
        end
      end

      // A new page or stride in T3 wins over the cover written from T4.
      if (valid_t3 && target_t3[e] && (alloc_t3 || restride_t3)) begin
        entry_cover[e*COVER_W+:COVER_W] <= {COVER_W{1'b0}};
      end else if (advance_t4 && entry_t4[e]) begin
        entry_cover[e*COVER_W+:COVER_W] <= cover_new_t4;
      end
    end
  end

  // T4 REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      advance_t4 <= 1'b0;
    end else begin
      advance_t4 <= core_on && valid_t3 && hit_any_t3 && advance_t3;
    end
  end

  always @(posedge clk) begin
    trigger_t4 <= trigger_t3;
    adv_t4     <= adv_t3;
    cover_t4   <= cover_t3;
    page_t4    <= page_t3;
    off_t4     <= off_t3;
    stride_t4  <= stride_t3;
    entry_t4   <= target_t3;
  end

  // T4 WINDOW
  // The window is the steps distance to distance + degree - 1 past the
  // miss. Steps up to the cover were requested by earlier windows and are
  // skipped. A zero degree or distance counts as one.
  assign distance_t4 = (ctl_pf_distance == {DISTANCE_W{1'b0}}) ? {{(COVER_W - 1) {1'b0}}, 1'b1}
      : {{(COVER_W - DISTANCE_W) {1'b0}}, ctl_pf_distance};
  assign degree_t4 = (ctl_pf_degree == {DEGREE_W{1'b0}}) ? {{(COVER_W - 1) {1'b0}}, 1'b1}
      : {{(COVER_W - DEGREE_W) {1'b0}}, ctl_pf_degree};
  assign end_step_t4 = distance_t4 + degree_t4 - 1'b1;
  assign covered_t4 = cover_t4 >= {{(COVER_W - ADV_W) {1'b0}}, adv_t4};
  assign shifted_t4 = covered_t4 ? cover_t4 - {{(COVER_W - ADV_W) {1'b0}}, adv_t4}
      : {COVER_W{1'b0}};
  assign first_t4 = (shifted_t4 + 1'b1 > distance_t4) ? shifted_t4 + 1'b1 : distance_t4;
  assign count_t4 = (end_step_t4 >= first_t4) ? end_step_t4 - first_t4 + 1'b1 : {COVER_W{1'b0}};
  assign cover_new_t4 = trigger_t4 ? end_step_t4 : shifted_t4;
  assign contig_t4 = cover_t4 != {COVER_W{1'b0}} && covered_t4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trn_win_valid <= 1'b0;
    end else begin
      trn_win_valid <= core_on && advance_t4 && trigger_t4 && count_t4 != {COVER_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    trn_win_page   <= page_t4;
    trn_win_offset <= off_t4;
    trn_win_step   <= stride_t4;
    trn_win_first  <= first_t4;
    trn_win_next   <= first_t4 + count_t4;
    trn_win_count  <= count_t4;
    trn_win_contig <= contig_t4;
  end

endmodule
