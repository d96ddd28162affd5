// APB4 register block with the error log, counters and maintenance sequencer.
module cl2_regs #(
    parameter integer BANKS        = 4,
    parameter integer SETS         = 512,
    parameter integer HAS_PREFETCH = 1,
    parameter integer HAS_ATOMICS  = 1,
    parameter integer HAS_IO       = 1,
    parameter integer HAS_ECC      = 1,
    parameter integer HAS_COUNTERS = 1
) (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq,
    ctl_part_mask,
    ctl_mask_write,
    ctl_init_done,
    ctl_scrub_interval,
    ctl_pf_enable,
    ctl_pf_degree,
    ctl_pf_distance,
    ctl_pf_threshold,
    bank_init_done,
    bank_err_valid,
    bank_err_type,
    bank_err_line,
    bank_err_syndrome,
    axm_err_valid,
    axm_err_line,
    axm_err_bank,
    bank_scrub_pass,
    bank_perf_event,
    adp_req_event,
    axm_ar_event,
    axm_aw_event,
    mnt_req_valid,
    mnt_req_op,
    mnt_req_line,
    mnt_req_set,
    mnt_req_way,
    bank_mnt_take,
    bank_mnt_done,
    bank_mnt_status,
    mnt_fence_open,
    mnt_fence_close,
    mnt_fence_line,
    mnt_fence_mask,
    axm_fence_done,
    axm_fence_err
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  /* verilator lint_off UNUSEDSIGNAL */  // the bank hash ignores bank bits above the bank count
  `include "cl2_defs.vh"
  `include "cl2_geom.vh"
  `include "cl2_regs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  // CONSTANTS
  localparam integer PORTS = 2;  // AXI master ports
  localparam integer DATA_W = CL2_APB_DATA_W;
  localparam integer STRB_W = DATA_W / 8;
  localparam integer PASS_W = $clog2(BANKS + 1);  // scrub passes ending in one cycle
  localparam [CL2_BUILD_BANKS_W-1:0] BUILD_BANKS = BANKS[CL2_BUILD_BANKS_W-1:0];
  localparam integer SETS_LOG2 = $clog2(SETS);
  localparam [CL2_BUILD_SETS_W-1:0] BUILD_SETS = SETS_LOG2[CL2_BUILD_SETS_W-1:0];
  localparam [DATA_W-1:0] BUILD_VALUE = ({{(DATA_W - CL2_BUILD_BANKS_W) {1'b0}}, BUILD_BANKS}
      << CL2_BUILD_BANKS_LSB) | ({{(DATA_W - CL2_BUILD_SETS_W) {1'b0}}, BUILD_SETS}
      << CL2_BUILD_SETS_LSB) | ((HAS_PREFETCH != 0) ? (32'd1 << CL2_BUILD_PREFETCH) : 32'd0)
      | ((HAS_ATOMICS != 0) ? (32'd1 << CL2_BUILD_ATOMICS) : 32'd0)
      | ((HAS_IO != 0) ? (32'd1 << CL2_BUILD_IO) : 32'd0)
      | ((HAS_ECC != 0) ? (32'd1 << CL2_BUILD_ECC) : 32'd0)
      | ((HAS_COUNTERS != 0) ? (32'd1 << CL2_BUILD_COUNTERS) : 32'd0);
  localparam [CL2_PF_DEGREE_W-1:0] PF_DEGREE_RESET = 3'd1;
  localparam [CL2_PF_DISTANCE_W-1:0] PF_DISTANCE_RESET = 4'd1;
  localparam [CL2_PF_THRESHOLD_W-1:0] PF_THRESHOLD_RESET = CL2_PF_THRESHOLD_RESET[CL2_PF_THRESHOLD_W-1:0];
  localparam [CL2_PF_THRESHOLD_W-1:0] PF_THRESHOLD_MAX = CL2_PF_THRESHOLD_MAX[CL2_PF_THRESHOLD_W-1:0];

  // PORTS
  input wire clk;
  input wire rst_n;

  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  /* verilator lint_off UNUSEDSIGNAL */  // byte address, bits 1:0 are ignored
  input wire [CL2_APB_ADDR_W-1:0] apb_paddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [DATA_W-1:0] apb_pwdata;
  input wire [STRB_W-1:0] apb_pstrb;
  /* verilator lint_off UNUSEDSIGNAL */  // every register is open to every privilege level
  input wire [2:0] apb_pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [DATA_W-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;
  output wire irq;

  output wire [CL2_PART_MASKS*CL2_PART_MASK_W-1:0] ctl_part_mask;
  output wire ctl_mask_write;
  output wire ctl_init_done;
  output wire [CL2_SCRUB_INTERVAL_W-1:0] ctl_scrub_interval;
  output wire [CL2_NCORE-1:0] ctl_pf_enable;
  output wire [CL2_NCORE*CL2_PF_DEGREE_W-1:0] ctl_pf_degree;
  output wire [CL2_NCORE*CL2_PF_DISTANCE_W-1:0] ctl_pf_distance;
  output wire [CL2_PF_THRESHOLD_W-1:0] ctl_pf_threshold;

  input wire [BANKS-1:0] bank_init_done;
  input wire [BANKS*CL2_ERR_PORTS-1:0] bank_err_valid;
  input wire [BANKS*CL2_ERR_PORTS*CL2_ERR_TYPE_W-1:0] bank_err_type;
  input wire [BANKS*CL2_ERR_PORTS*CL2_LA_W-1:0] bank_err_line;
  input wire [BANKS*CL2_ERR_PORTS*CL2_SYNDROME_W-1:0] bank_err_syndrome;
  input wire [PORTS-1:0] axm_err_valid;
  input wire [PORTS*CL2_LA_W-1:0] axm_err_line;
  input wire [PORTS*CL2_BANK_ID_W-1:0] axm_err_bank;
  /* verilator lint_off UNUSEDSIGNAL */  // no scrubber without HAS_ECC
  input wire [BANKS-1:0] bank_scrub_pass;
  /* verilator lint_on UNUSEDSIGNAL */

  input wire [BANKS*CL2_PEV_N-1:0] bank_perf_event;
  input wire [CL2_NCORE-1:0] adp_req_event;
  input wire [PORTS-1:0] axm_ar_event;
  input wire [PORTS-1:0] axm_aw_event;

  output wire [BANKS-1:0] mnt_req_valid;
  output wire [BANKS*CL2_MOP_W-1:0] mnt_req_op;
  output wire [BANKS*CL2_LA_W-1:0] mnt_req_line;
  output wire [BANKS*CL2_SET_W-1:0] mnt_req_set;
  output wire [BANKS*CL2_WAY_W-1:0] mnt_req_way;
  input wire [BANKS-1:0] bank_mnt_take;
  input wire [BANKS-1:0] bank_mnt_done;
  input wire [BANKS*CL2_STATUS_W-1:0] bank_mnt_status;
  output wire [BANKS-1:0] mnt_fence_open;
  output wire [BANKS-1:0] mnt_fence_close;
  output wire [CL2_LA_W-1:0] mnt_fence_line;
  output wire [CL2_LA_W-1:0] mnt_fence_mask;
  input wire [BANKS-1:0] axm_fence_done;
  input wire [BANKS-1:0] axm_fence_err;

  reg [CL2_INT_W-1:0] int_status_q;
  reg [CL2_INT_W-1:0] int_enable_q;
  reg [CL2_PART_MASK_W-1:0] part_mask_q[0:CL2_PART_MASKS-1];
  reg init_done_q;
  wire [CL2_SCRUB_INTERVAL_W-1:0] scrub_interval;
  wire [CL2_CNT_W-1:0] scrub_passes;
  wire [CL2_NCORE-1:0] pf_enable;
  wire [CL2_NCORE*CL2_PF_DEGREE_W-1:0] pf_degree;
  wire [CL2_NCORE*CL2_PF_DISTANCE_W-1:0] pf_distance;
  wire [CL2_PF_THRESHOLD_W-1:0] pf_threshold;

  // UNIT RESPONSES
  wire [DATA_W-1:0] elg_reg_rdata;
  wire elg_reg_hit;
  wire elg_reg_err;
  wire [CL2_INT_ERR_W-1:0] elg_int_set;
  wire [DATA_W-1:0] prf_reg_rdata;
  wire prf_reg_hit;
  wire [DATA_W-1:0] mnt_reg_rdata;
  wire mnt_reg_hit;
  wire mnt_reg_err;
  wire [CL2_INT_W-CL2_INT_ERR_W-1:0] mnt_int_set;

  // APB DECODE
  // The same decode serves the setup cycle, where read data and PSLVERR are
  // registered, and the access cycle, where writes take effect.
  reg [DATA_W-1:0] read_value;
  reg mapped;
  reg read_only;
  reg select_int_status;
  reg select_int_enable;
  reg [CL2_PART_MASKS-1:0] select_part_mask;
  /* verilator lint_off UNUSEDSIGNAL */  // the scrubber and prefetcher may be left out
  reg select_scrub_interval;
  reg select_scrub_passes;
  reg [CL2_NCORE-1:0] select_pf_ctrl;
  reg select_pf_threshold;
  /* verilator lint_on UNUSEDSIGNAL */

  localparam [CL2_APB_ADDR_W-1:0] PART_CORE_END = CL2_REG_PART_MASK_CORE
      + CL2_REG_STRIDE[CL2_APB_ADDR_W-1:0] * CL2_NCORE[CL2_APB_ADDR_W-1:0];
  localparam [CL2_APB_ADDR_W-1:0] PF_CTRL_END = CL2_REG_PF_CTRL
      + CL2_REG_STRIDE[CL2_APB_ADDR_W-1:0] * CL2_NCORE[CL2_APB_ADDR_W-1:0];
  wire [CL2_APB_ADDR_W-1:0] word_addr = {apb_paddr[CL2_APB_ADDR_W-1:2], 2'b00};
  wire in_part_core = (word_addr >= CL2_REG_PART_MASK_CORE) && (word_addr < PART_CORE_END);
  wire in_pf_ctrl = (word_addr >= CL2_REG_PF_CTRL) && (word_addr < PF_CTRL_END);
  wire [3:0] core_index = {1'b0, word_addr[4:2]};

  always @* begin
    read_value            = {DATA_W{1'b0}};
    mapped                = 1'b1;
    read_only             = 1'b0;
    select_int_status     = 1'b0;
    select_int_enable     = 1'b0;
    select_part_mask      = {CL2_PART_MASKS{1'b0}};
    select_scrub_interval = 1'b0;
    select_scrub_passes   = 1'b0;
    select_pf_ctrl        = {CL2_NCORE{1'b0}};
    select_pf_threshold   = 1'b0;

    if (in_part_core) begin
      select_part_mask[core_index]    = 1'b1;
      read_value[CL2_PART_MASK_W-1:0] = part_mask_q[core_index];
    end else if (in_pf_ctrl) begin
      select_pf_ctrl[core_index[2:0]] = 1'b1;
      read_value[CL2_PF_ENABLE] = pf_enable[core_index[2:0]];
      read_value[CL2_PF_DEGREE_LSB+:CL2_PF_DEGREE_W] =
          pf_degree[core_index[2:0]*CL2_PF_DEGREE_W+:CL2_PF_DEGREE_W];
      read_value[CL2_PF_DISTANCE_LSB+:CL2_PF_DISTANCE_W] =
          pf_distance[core_index[2:0]*CL2_PF_DISTANCE_W+:CL2_PF_DISTANCE_W];
    end else begin
      case (word_addr)
        CL2_REG_ID: begin
          read_value = CL2_ID_VALUE;
          read_only  = 1'b1;
        end
        CL2_REG_VERSION: begin
          read_value = CL2_VERSION_VALUE;
          read_only  = 1'b1;
        end
        CL2_REG_BUILD: begin
          read_value = BUILD_VALUE;
          read_only  = 1'b1;
        end
        CL2_REG_STATUS: begin
          read_value[CL2_STATUS_INIT_DONE] = init_done_q;
          read_only = 1'b1;
        end
        CL2_REG_INT_STATUS: begin
          read_value[CL2_INT_W-1:0] = int_status_q;
          select_int_status = 1'b1;
        end
        CL2_REG_INT_ENABLE: begin
          read_value[CL2_INT_W-1:0] = int_enable_q;
          select_int_enable = 1'b1;
        end
        CL2_REG_PART_MASK_IO: begin
          read_value[CL2_PART_MASK_W-1:0] = part_mask_q[CL2_NCORE];
          select_part_mask[CL2_NCORE] = 1'b1;
        end
        CL2_REG_SCRUB_INTERVAL: begin
          read_value[CL2_SCRUB_INTERVAL_W-1:0] = scrub_interval;
          select_scrub_interval = 1'b1;
        end
        CL2_REG_SCRUB_PASSES: begin
          read_value = scrub_passes;
          select_scrub_passes = 1'b1;
        end
        CL2_REG_PF_THRESHOLD: begin
          read_value[CL2_PF_THRESHOLD_W-1:0] = pf_threshold;
          select_pf_threshold = 1'b1;
        end
        default: begin
          read_value = elg_reg_rdata | mnt_reg_rdata;
          mapped = elg_reg_hit || prf_reg_hit || mnt_reg_hit;
        end
      endcase
    end
  end

  wire access_error = !mapped || (apb_pwrite && read_only) || elg_reg_err || mnt_reg_err;

  // APB RESPONSE
  // PREADY comes from reset state only, so it is low in reset and outside an
  // access phase whose setup was seen. An access phase whose setup phase fell
  // inside reset has no registered read data yet, so it gets one wait state
  // while the data is registered. An access to 0x400 to 0x7FF waits one more
  // cycle, in which cl2_perf reads its counters from the decode it registered
  // at the setup phase, because no APB input may reach a counter flop
  // directly. A write takes effect only if its setup phase found no error.
  localparam integer COUNTER_RANGE_W = 10;  // 0x400 to 0x7FF
  wire counter_range = word_addr[CL2_APB_ADDR_W-1:COUNTER_RANGE_W]
      == CL2_REG_PERF_CTRL[CL2_APB_ADDR_W-1:COUNTER_RANGE_W];
  wire setup = apb_psel && !apb_penable;
  wire access = apb_psel && apb_penable;
  reg setup_seen_q;
  reg counter_wait_q;
  reg counter_write_q;  // last cycle of a write to the counter offsets
  wire late_access = access && !setup_seen_q;
  wire capture = setup || late_access;
  reg [DATA_W-1:0] prdata_q;
  reg pslverr_q;
  wire write_ok = access && apb_pready && apb_pwrite && !pslverr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_seen_q    <= 1'b0;
      counter_wait_q  <= 1'b0;
      counter_write_q <= 1'b0;
      prdata_q        <= {DATA_W{1'b0}};
      pslverr_q       <= 1'b0;
    end else begin
      setup_seen_q    <= capture || (setup_seen_q && !(access && apb_pready));
      counter_wait_q  <= capture && counter_range;
      counter_write_q <= counter_wait_q && access && apb_pwrite;
      if (capture) begin
        prdata_q  <= apb_pwrite ? {DATA_W{1'b0}} : read_value;
        pslverr_q <= access_error;
      end else if (counter_wait_q) begin
        prdata_q <= apb_pwrite ? {DATA_W{1'b0}} : prf_reg_rdata;
      end else begin
        prdata_q  <= {DATA_W{1'b0}};
        pslverr_q <= 1'b0;
      end
    end
  end

  assign apb_prdata  = prdata_q;
  assign apb_pslverr = pslverr_q && apb_pready;
  assign apb_pready  = rst_n && setup_seen_q && !counter_wait_q;

  // BYTE LANES
  reg [DATA_W-1:0] lane_mask;

  always @* begin : lane_expand
    integer lane;
    for (lane = 0; lane < STRB_W; lane = lane + 1) begin
      lane_mask[lane*8+:8] = {8{apb_pstrb[lane]}};
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */  // only the scrub pass count is 32 bits wide
  wire [DATA_W-1:0] write_bits = apb_pwdata & lane_mask;
  /* verilator lint_on UNUSEDSIGNAL */

  // INTERRUPTS
  // A new event wins over a write-1-to-clear in the same cycle, so no event
  // is lost.
  wire [CL2_INT_W-1:0] int_set = {mnt_int_set, elg_int_set};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status_q <= {CL2_INT_W{1'b0}};
      int_enable_q <= {CL2_INT_W{1'b0}};
    end else begin
      if (write_ok && select_int_status) begin
        int_status_q <= (int_status_q & ~write_bits[CL2_INT_W-1:0]) | int_set;
      end else begin
        int_status_q <= int_status_q | int_set;
      end
      if (write_ok && select_int_enable) begin
        int_enable_q <= (int_enable_q & ~lane_mask[CL2_INT_W-1:0]) | write_bits[CL2_INT_W-1:0];
      end
    end
  end

  reg irq_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(int_status_q & int_enable_q);
    end
  end

  assign irq = irq_q;

  // PARTITION MASKS
  reg mask_write_q;

  always @(posedge clk or negedge rst_n) begin : mask_update
    integer mask;
    if (!rst_n) begin
      mask_write_q <= 1'b0;
      for (mask = 0; mask < CL2_PART_MASKS; mask = mask + 1) begin
        part_mask_q[mask] <= {CL2_PART_MASK_W{1'b0}};
      end
    end else begin
      mask_write_q <= write_ok && (|select_part_mask);
      for (mask = 0; mask < CL2_PART_MASKS; mask = mask + 1) begin
        if (write_ok && select_part_mask[mask]) begin
          part_mask_q[mask] <= (part_mask_q[mask] & ~lane_mask[CL2_PART_MASK_W-1:0])
              | write_bits[CL2_PART_MASK_W-1:0];
        end
      end
    end
  end

  genvar mask_index;
  generate
    for (mask_index = 0; mask_index < CL2_PART_MASKS; mask_index = mask_index + 1) begin : g_mask
      assign ctl_part_mask[mask_index*CL2_PART_MASK_W+:CL2_PART_MASK_W] = part_mask_q[mask_index];
    end
  endgenerate

  assign ctl_mask_write = mask_write_q;

  // SCRUBBER
  // Several banks can end a pass in one cycle, so the pulses are added up
  // and registered before the count adds them.
  generate
    if (HAS_ECC != 0) begin : g_scrub
      reg [CL2_SCRUB_INTERVAL_W-1:0] interval_q;
      reg [CL2_CNT_W-1:0] passes_q;
      reg [PASS_W-1:0] pass_count;
      reg [PASS_W-1:0] pass_count_q;

      always @* begin : pass_tally
        integer bank;
        pass_count = {PASS_W{1'b0}};
        for (bank = 0; bank < BANKS; bank = bank + 1) begin
          pass_count = pass_count + {{(PASS_W - 1) {1'b0}}, bank_scrub_pass[bank]};
        end
      end

      always @(posedge clk or negedge rst_n) begin : scrub_update
        reg [CL2_CNT_W:0] sum;
        if (!rst_n) begin
          interval_q   <= {CL2_SCRUB_INTERVAL_W{1'b0}};
          passes_q     <= {CL2_CNT_W{1'b0}};
          pass_count_q <= {PASS_W{1'b0}};
        end else begin
          pass_count_q <= pass_count;
          if (write_ok && select_scrub_interval) begin
            interval_q <= (interval_q & ~lane_mask[CL2_SCRUB_INTERVAL_W-1:0])
                | write_bits[CL2_SCRUB_INTERVAL_W-1:0];
          end
          sum = {1'b0, passes_q} + {{(CL2_CNT_W + 1 - PASS_W) {1'b0}}, pass_count_q};
          if (write_ok && select_scrub_passes) begin
            passes_q <= (passes_q & ~lane_mask) | write_bits;
          end else if (sum[CL2_CNT_W]) begin
            passes_q <= {CL2_CNT_W{1'b1}};
          end else begin
            passes_q <= sum[CL2_CNT_W-1:0];
          end
        end
      end

      assign scrub_interval = interval_q;
      assign scrub_passes   = passes_q;
    end else begin : g_no_scrub
      assign scrub_interval = {CL2_SCRUB_INTERVAL_W{1'b0}};
      assign scrub_passes   = {CL2_CNT_W{1'b0}};
    end
  endgenerate

  assign ctl_scrub_interval = scrub_interval;

  // PREFETCHER
  // A degree or distance written as 0 is kept as 1, and a threshold above
  // the MSHR count is kept as the MSHR count.
  generate
    if (HAS_PREFETCH != 0) begin : g_pf
      reg [CL2_NCORE-1:0] enable_q;
      reg [CL2_PF_DEGREE_W-1:0] degree_q[0:CL2_NCORE-1];
      reg [CL2_PF_DISTANCE_W-1:0] distance_q[0:CL2_NCORE-1];
      reg [CL2_PF_THRESHOLD_W-1:0] threshold_q;
      wire [CL2_PF_THRESHOLD_W-1:0] threshold_new = (threshold_q
          & ~lane_mask[CL2_PF_THRESHOLD_W-1:0]) | write_bits[CL2_PF_THRESHOLD_W-1:0];

      always @(posedge clk or negedge rst_n) begin : pf_update
        integer core;
        reg [DATA_W-1:0] merged;
        if (!rst_n) begin
          enable_q    <= {CL2_NCORE{1'b0}};
          threshold_q <= PF_THRESHOLD_RESET;
          for (core = 0; core < CL2_NCORE; core = core + 1) begin
            degree_q[core]   <= PF_DEGREE_RESET;
            distance_q[core] <= PF_DISTANCE_RESET;
          end
        end else begin
          for (core = 0; core < CL2_NCORE; core = core + 1) begin
            if (write_ok && select_pf_ctrl[core]) begin
              merged = {DATA_W{1'b0}};
              merged[CL2_PF_ENABLE] = enable_q[core];
              merged[CL2_PF_DEGREE_LSB+:CL2_PF_DEGREE_W] = degree_q[core];
              merged[CL2_PF_DISTANCE_LSB+:CL2_PF_DISTANCE_W] = distance_q[core];
              merged = (merged & ~lane_mask) | write_bits;
              enable_q[core] <= merged[CL2_PF_ENABLE];
              if (merged[CL2_PF_DEGREE_LSB+:CL2_PF_DEGREE_W] == {CL2_PF_DEGREE_W{1'b0}}) begin
                degree_q[core] <= PF_DEGREE_RESET;
              end else begin
                degree_q[core] <= merged[CL2_PF_DEGREE_LSB+:CL2_PF_DEGREE_W];
              end
              if (merged[CL2_PF_DISTANCE_LSB+:CL2_PF_DISTANCE_W] == {CL2_PF_DISTANCE_W{1'b0}}) begin
                distance_q[core] <= PF_DISTANCE_RESET;
              end else begin
                distance_q[core] <= merged[CL2_PF_DISTANCE_LSB+:CL2_PF_DISTANCE_W];
              end
            end
          end
          if (write_ok && select_pf_threshold) begin
            threshold_q <= (threshold_new > PF_THRESHOLD_MAX) ? PF_THRESHOLD_MAX : threshold_new;
          end
        end
      end

      genvar core_slot;
      for (core_slot = 0; core_slot < CL2_NCORE; core_slot = core_slot + 1) begin : g_core
        assign pf_degree[core_slot*CL2_PF_DEGREE_W+:CL2_PF_DEGREE_W] = degree_q[core_slot];
        assign pf_distance[core_slot*CL2_PF_DISTANCE_W+:CL2_PF_DISTANCE_W] = distance_q[core_slot];
      end

      assign pf_enable    = enable_q;
      assign pf_threshold = threshold_q;
    end else begin : g_no_pf
      assign pf_enable    = {CL2_NCORE{1'b0}};
      assign pf_degree    = {(CL2_NCORE * CL2_PF_DEGREE_W) {1'b0}};
      assign pf_distance  = {(CL2_NCORE * CL2_PF_DISTANCE_W) {1'b0}};
      assign pf_threshold = {CL2_PF_THRESHOLD_W{1'b0}};
    end
  endgenerate

  assign ctl_pf_enable    = pf_enable;
  assign ctl_pf_degree    = pf_degree;
  assign ctl_pf_distance  = pf_distance;
  assign ctl_pf_threshold = pf_threshold;

  // INIT DONE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= &bank_init_done;
    end
  end

  assign ctl_init_done = init_done_q;

  // UNITS
  cl2_errlog #(
      .BANKS(BANKS)
  ) u_errlog (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctl_reg_addr     (word_addr),
      .ctl_reg_pwrite   (apb_pwrite),
      .ctl_reg_wdata    (apb_pwdata),
      .ctl_reg_wmask    (lane_mask),
      .ctl_reg_write    (write_ok),
      .elg_reg_rdata    (elg_reg_rdata),
      .elg_reg_hit      (elg_reg_hit),
      .elg_reg_err      (elg_reg_err),
      .elg_int_set      (elg_int_set),
      .bank_err_valid   (bank_err_valid),
      .bank_err_type    (bank_err_type),
      .bank_err_line    (bank_err_line),
      .bank_err_syndrome(bank_err_syndrome),
      .axm_err_valid    (axm_err_valid),
      .axm_err_line     (axm_err_line),
      .axm_err_bank     (axm_err_bank)
  );

  cl2_perf #(
      .BANKS       (BANKS),
      .HAS_PREFETCH(HAS_PREFETCH),
      .HAS_ECC     (HAS_ECC),
      .HAS_COUNTERS(HAS_COUNTERS)
  ) u_perf (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_reg_addr   (word_addr),
      .ctl_reg_pwrite (apb_pwrite),
      .ctl_reg_wdata  (apb_pwdata),
      .ctl_reg_wmask  (lane_mask),
      .ctl_reg_capture(capture),
      .ctl_reg_write  (counter_write_q),
      .prf_reg_rdata  (prf_reg_rdata),
      .prf_reg_hit    (prf_reg_hit),
      .bank_perf_event(bank_perf_event),
      .adp_req_event  (adp_req_event),
      .axm_ar_event   (axm_ar_event),
      .axm_aw_event   (axm_aw_event)
  );

  cl2_maint #(
      .BANKS(BANKS),
      .SETS (SETS)
  ) u_maint (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_reg_addr   (word_addr),
      .ctl_reg_pwrite (apb_pwrite),
      .ctl_reg_wdata  (apb_pwdata),
      .ctl_reg_wmask  (lane_mask),
      .ctl_reg_write  (write_ok),
      .ctl_init_done  (init_done_q),
      .mnt_reg_rdata  (mnt_reg_rdata),
      .mnt_reg_hit    (mnt_reg_hit),
      .mnt_reg_err    (mnt_reg_err),
      .mnt_int_set    (mnt_int_set),
      .mnt_req_valid  (mnt_req_valid),
      .mnt_req_op     (mnt_req_op),
      .mnt_req_line   (mnt_req_line),
      .mnt_req_set    (mnt_req_set),
      .mnt_req_way    (mnt_req_way),
      .bank_mnt_take  (bank_mnt_take),
      .bank_mnt_done  (bank_mnt_done),
      .bank_mnt_status(bank_mnt_status),
      .mnt_fence_open (mnt_fence_open),
      .mnt_fence_close(mnt_fence_close),
      .mnt_fence_line (mnt_fence_line),
      .mnt_fence_mask (mnt_fence_mask),
      .axm_fence_done (axm_fence_done),
      .axm_fence_err  (axm_fence_err)
  );

endmodule
