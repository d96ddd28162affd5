// Bank error ports, performance events, demand misses and MSHR count, all registered.
module cl2_bank_events #(
    parameter integer HAS_ECC = 1
) (
    clk,
    rst_n,
    evt_array_v,
    evt_array_uncorr,
    evt_array_syndrome,
    evt_array_line,
    evt_vic_v,
    evt_vic_uncorr,
    evt_vic_syndrome,
    evt_vic_line,
    evt_fill_err,
    evt_fill_err_line,
    evt_proto_err,
    evt_proto_err_line,
    evt_lookup,
    evt_lookup_src,
    evt_lookup_hit,
    evt_lookup_line,
    evt_evict,
    evt_dirty_wb,
    evt_snoop,
    evt_snp_data,
    evt_snp_mshr,
    evt_grant_data,
    evt_sfwd,
    evt_grant_mshr,
    evt_alloc,
    evt_alloc_mshr,
    evt_wp_right,
    evt_wp_wrong,
    evt_pf_issue,
    evt_pf_useful,
    evt_pf_first_hit,
    mshr_valid,
    bank_err_valid,
    bank_err_type,
    bank_err_line,
    bank_err_syndrome,
    bank_perf_event,
    bank_miss_valid,
    bank_miss_core,
    bank_miss_line,
    bank_mshr_used
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Port numbers as CL2_ERR_PORT_* of cl2_regs.vh. That header cannot be
  // included beside cl2_defs.vh while both declare CL2_SCRUB_INTERVAL_W.
  localparam integer PORTS = 4;
  localparam integer PORT_ARRAY = 0;
  localparam integer PORT_FILL = 1;
  localparam integer PORT_PROTOCOL = 2;
  localparam integer PORT_VICTIM = 3;
  localparam integer USED_W = CL2_MSHR_W + 1;

  input wire clk;
  input wire rst_n;

  // DATA ARRAY READ WITH AN ECC EVENT
  input wire evt_array_v;
  input wire evt_array_uncorr;
  input wire [CL2_SYNDROME_W-1:0] evt_array_syndrome;
  input wire [CL2_LA_W-1:0] evt_array_line;

  // VICTIM RAM READ WITH AN ECC EVENT
  input wire evt_vic_v;
  input wire evt_vic_uncorr;
  input wire [CL2_SYNDROME_W-1:0] evt_vic_syndrome;
  input wire [CL2_LA_W-1:0] evt_vic_line;

  // FILL AND PROTOCOL ERRORS
  input wire evt_fill_err;
  input wire [CL2_LA_W-1:0] evt_fill_err_line;
  input wire evt_proto_err;
  input wire [CL2_LA_W-1:0] evt_proto_err_line;

  // FIRST P4 OF A REQUEST
  input wire evt_lookup;
  input wire [CL2_SRC_W-1:0] evt_lookup_src;
  input wire evt_lookup_hit;
  input wire [CL2_LA_W-1:0] evt_lookup_line;

  // OTHER EVENTS
  input wire evt_evict;
  input wire evt_dirty_wb;
  input wire evt_snoop;
  input wire evt_snp_data;  // snoop response with data for an MSHR snoop
  input wire [CL2_MSHR_W-1:0] evt_snp_mshr;
  input wire evt_grant_data;  // data grant of a request at P4
  input wire evt_sfwd;  // snoop data sent straight to the requester
  input wire [CL2_MSHR_W-1:0] evt_grant_mshr;
  input wire evt_alloc;
  input wire [CL2_MSHR_W-1:0] evt_alloc_mshr;
  input wire evt_wp_right;
  input wire evt_wp_wrong;
  input wire evt_pf_issue;
  input wire evt_pf_useful;
  input wire evt_pf_first_hit;  // at the lookup's P4, the line was prefetched and not yet used
  input wire [CL2_MSHRS-1:0] mshr_valid;

  // REGISTER BLOCK
  output reg [PORTS-1:0] bank_err_valid;
  output reg [PORTS*CL2_ERR_TYPE_W-1:0] bank_err_type;
  output reg [PORTS*CL2_LA_W-1:0] bank_err_line;
  output reg [PORTS*CL2_SYNDROME_W-1:0] bank_err_syndrome;
  output reg [CL2_PEV_N-1:0] bank_perf_event;

  // PREFETCHER
  output reg bank_miss_valid;
  output reg [CL2_CORE_W-1:0] bank_miss_core;
  output reg [CL2_LA_W-1:0] bank_miss_line;
  output reg [USED_W-1:0] bank_mshr_used;

  // ERROR PORTS
  // The ECC inputs are tied off without ECC, so no array event can be
  // reported by a build that stores no check bits.
  wire array_v = (HAS_ECC != 0) && evt_array_v;
  wire victim_v = (HAS_ECC != 0) && evt_vic_v;
  wire [PORTS-1:0] err_valid_next;
  wire [PORTS*CL2_ERR_TYPE_W-1:0] err_type_next;
  wire [PORTS*CL2_LA_W-1:0] err_line_next;
  wire [PORTS*CL2_SYNDROME_W-1:0] err_syndrome_next;

  assign err_valid_next[PORT_ARRAY] = array_v;
  assign err_valid_next[PORT_FILL] = evt_fill_err;
  assign err_valid_next[PORT_PROTOCOL] = evt_proto_err;
  assign err_valid_next[PORT_VICTIM] = victim_v;

  assign err_type_next[PORT_ARRAY*CL2_ERR_TYPE_W+:CL2_ERR_TYPE_W] =
      evt_array_uncorr ? CL2_ERR_ECC_UNCORR : CL2_ERR_ECC_CORR;
  assign err_type_next[PORT_FILL*CL2_ERR_TYPE_W+:CL2_ERR_TYPE_W] = CL2_ERR_FILL_BUS;
  assign err_type_next[PORT_PROTOCOL*CL2_ERR_TYPE_W+:CL2_ERR_TYPE_W] = CL2_ERR_PROTOCOL;
  assign err_type_next[PORT_VICTIM*CL2_ERR_TYPE_W+:CL2_ERR_TYPE_W] =
      evt_vic_uncorr ? CL2_ERR_ECC_UNCORR : CL2_ERR_ECC_CORR;

  assign err_line_next[PORT_ARRAY*CL2_LA_W+:CL2_LA_W] = evt_array_line;
  assign err_line_next[PORT_FILL*CL2_LA_W+:CL2_LA_W] = evt_fill_err_line;
  assign err_line_next[PORT_PROTOCOL*CL2_LA_W+:CL2_LA_W] = evt_proto_err_line;
  assign err_line_next[PORT_VICTIM*CL2_LA_W+:CL2_LA_W] = evt_vic_line;

  assign err_syndrome_next[PORT_ARRAY*CL2_SYNDROME_W+:CL2_SYNDROME_W] = evt_array_syndrome;
  assign err_syndrome_next[PORT_FILL*CL2_SYNDROME_W+:CL2_SYNDROME_W] = {CL2_SYNDROME_W{1'b0}};
  assign err_syndrome_next[PORT_PROTOCOL*CL2_SYNDROME_W+:CL2_SYNDROME_W] = {CL2_SYNDROME_W{1'b0}};
  assign err_syndrome_next[PORT_VICTIM*CL2_SYNDROME_W+:CL2_SYNDROME_W] = evt_vic_syndrome;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_err_valid <= {PORTS{1'b0}};
    end else begin
      bank_err_valid <= err_valid_next;
    end
  end

  always @(posedge clk) begin
    bank_err_type     <= err_type_next;
    bank_err_line     <= err_line_next;
    bank_err_syndrome <= err_syndrome_next;
  end

  // CACHE-TO-CACHE FORWARDS
  // Snoop data sent straight to the requester counts as a forward. A request
  // whose snoop data went into a line buffer is marked in its MSHR, and its
  // data grant counts.
  reg [CL2_MSHRS-1:0] snooped_data_q;
  wire c2c = evt_sfwd || (evt_grant_data && snooped_data_q[evt_grant_mshr]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snooped_data_q <= {CL2_MSHRS{1'b0}};
    end else begin
      if (evt_snp_data) begin
        snooped_data_q[evt_snp_mshr] <= 1'b1;
      end
      if (evt_alloc) begin
        snooped_data_q[evt_alloc_mshr] <= 1'b0;
      end
    end
  end

  // PERFORMANCE EVENTS
  // Hits and misses count the first P4 of core and I/O requests, never
  // replays or prefetches.
  wire counted = evt_lookup && (evt_lookup_src <= CL2_SRC_IO);
  reg [CL2_PEV_N-1:0] event_next;

  always @(*) begin
    event_next                     = {CL2_PEV_N{1'b0}};
    event_next[CL2_PEV_HIT]        = counted && evt_lookup_hit;
    event_next[CL2_PEV_MISS]       = counted && !evt_lookup_hit;
    event_next[CL2_PEV_EVICT]      = evt_evict;
    event_next[CL2_PEV_DIRTY_WB]   = evt_dirty_wb;
    event_next[CL2_PEV_SNOOP]      = evt_snoop;
    event_next[CL2_PEV_C2C]        = c2c;
    event_next[CL2_PEV_WP_RIGHT]   = evt_wp_right;
    event_next[CL2_PEV_WP_WRONG]   = evt_wp_wrong;
    event_next[CL2_PEV_MSHR_FULL]  = &mshr_valid;
    event_next[CL2_PEV_PF_ISSUE]   = evt_pf_issue;
    event_next[CL2_PEV_PF_USEFUL]  = evt_pf_useful;
    event_next[CL2_PEV_ECC_CORR]   = array_v && !evt_array_uncorr;
    event_next[CL2_PEV_ECC_UNCORR] = array_v && evt_array_uncorr;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_perf_event <= {CL2_PEV_N{1'b0}};
    end else begin
      bank_perf_event <= event_next;
    end
  end

  // DEMAND MISSES
  // The first demand hit on a prefetched line is reported like a miss, so
  // the prefetcher keeps training on a stream it already covers.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_miss_valid <= 1'b0;
    end else begin
      bank_miss_valid <= (evt_lookup && (evt_lookup_src < CL2_SRC_IO) && !evt_lookup_hit) ||
          evt_pf_first_hit;
    end
  end

  always @(posedge clk) begin
    bank_miss_core <= evt_lookup_src[CL2_CORE_W-1:0];
    bank_miss_line <= evt_lookup_line;
  end

  // MSHRS IN USE
  reg [USED_W-1:0] used_next;
  integer m;

  always @(*) begin
    used_next = {USED_W{1'b0}};
    for (m = 0; m < CL2_MSHRS; m = m + 1) begin
      used_next = used_next + {{(USED_W - 1) {1'b0}}, mshr_valid[m]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_mshr_used <= {USED_W{1'b0}};
    end else begin
      bank_mshr_used <= used_next;
    end
  end

endmodule
