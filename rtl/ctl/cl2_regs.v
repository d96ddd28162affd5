// APB4 control and status registers with the error log.
module cl2_regs #(
    parameter integer BANKS        = 4,
    parameter integer SETS         = 512,
    /* verilator lint_off UNUSEDPARAM */  // units not built in this release read 0 in BUILD
    parameter integer HAS_PREFETCH = 1,
    parameter integer HAS_ATOMICS  = 1,
    parameter integer HAS_IO       = 1,
    /* verilator lint_on UNUSEDPARAM */
    parameter integer HAS_ECC      = 1,
    /* verilator lint_off UNUSEDPARAM */  // performance counters are not built in this release
    parameter integer HAS_COUNTERS = 1
    /* verilator lint_on UNUSEDPARAM */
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
    bank_init_done,
    bank_err_valid,
    bank_err_type,
    bank_err_line,
    bank_err_syndrome,
    axm_err_valid,
    axm_err_line,
    axm_err_bank
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are unused here
  `include "cl2_defs.vh"
  `include "cl2_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // CONSTANTS
  localparam integer PORTS = 2;  // AXI master ports
  localparam integer DATA_W = CL2_APB_DATA_W;
  localparam integer STRB_W = DATA_W / 8;
  localparam integer EVENT_W = 3;  // events of one kind in one cycle, at most BANKS + PORTS
  localparam integer CNT_ECC_CORR = 0;
  localparam integer CNT_ECC_UNCORR = 1;
  localparam integer CNT_BUS_ERR = 2;
  localparam integer CNT_PROTO_ERR = 3;
  localparam integer COUNTERS = 4;
  localparam [CL2_BUILD_BANKS_W-1:0] BUILD_BANKS = BANKS[CL2_BUILD_BANKS_W-1:0];
  localparam integer SETS_LOG2 = $clog2(SETS);
  localparam [CL2_BUILD_SETS_W-1:0] BUILD_SETS = SETS_LOG2[CL2_BUILD_SETS_W-1:0];

  // The prefetcher, far atomics, I/O port and performance counters are not
  // built in this release whatever their parameters, so their BUILD bits
  // read 0.
  localparam [DATA_W-1:0] BUILD_VALUE = ({{(DATA_W - CL2_BUILD_BANKS_W) {1'b0}}, BUILD_BANKS}
      << CL2_BUILD_BANKS_LSB) | ({{(DATA_W - CL2_BUILD_SETS_W) {1'b0}}, BUILD_SETS}
      << CL2_BUILD_SETS_LSB) | ((HAS_ECC != 0) ? (32'd1 << CL2_BUILD_ECC) : 32'd0);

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

  input wire [BANKS-1:0] bank_init_done;
  input wire [BANKS-1:0] bank_err_valid;
  input wire [BANKS*CL2_ERR_TYPE_W-1:0] bank_err_type;
  input wire [BANKS*CL2_LA_W-1:0] bank_err_line;
  input wire [BANKS*CL2_SYNDROME_W-1:0] bank_err_syndrome;
  input wire [PORTS-1:0] axm_err_valid;
  input wire [PORTS*CL2_LA_W-1:0] axm_err_line;
  input wire [PORTS*CL2_BANK_ID_W-1:0] axm_err_bank;

  // APB DECODE
  // The same decode serves the setup cycle, where read data and PSLVERR are
  // registered, and the access cycle, where writes take effect.
  reg [DATA_W-1:0] read_value;
  reg mapped;
  reg read_only;
  reg select_int_status;
  reg select_int_enable;
  reg [CL2_PART_MASKS-1:0] select_part_mask;
  reg select_err_clear;
  reg [COUNTERS-1:0] select_counter;

  reg [CL2_INT_W-1:0] int_status_q;
  reg [CL2_INT_W-1:0] int_enable_q;
  reg [CL2_PART_MASK_W-1:0] part_mask_q[0:CL2_PART_MASKS-1];
  reg init_done_q;
  reg log_valid_q;
  reg [CL2_ERR_TYPE_W-1:0] log_type_q;
  reg [CL2_SYNDROME_W-1:0] log_syndrome_q;
  reg [CL2_BANK_ID_W-1:0] log_bank_q;
  reg [CL2_LA_W-1:0] log_line_q;
  reg [CL2_CNT_W-1:0] counter_q[0:COUNTERS-1];

  localparam [CL2_APB_ADDR_W-1:0] PART_CORE_END = CL2_REG_PART_MASK_CORE
      + CL2_REG_STRIDE[CL2_APB_ADDR_W-1:0] * CL2_NCORE[CL2_APB_ADDR_W-1:0];
  wire [CL2_APB_ADDR_W-1:0] word_addr = {apb_paddr[CL2_APB_ADDR_W-1:2], 2'b00};
  wire in_part_core = (word_addr >= CL2_REG_PART_MASK_CORE) && (word_addr < PART_CORE_END);
  wire [3:0] part_core_index = {1'b0, word_addr[4:2]};

  always @* begin
    read_value        = {DATA_W{1'b0}};
    mapped            = 1'b1;
    read_only         = 1'b0;
    select_int_status = 1'b0;
    select_int_enable = 1'b0;
    select_part_mask  = {CL2_PART_MASKS{1'b0}};
    select_err_clear  = 1'b0;
    select_counter    = {COUNTERS{1'b0}};

    if (in_part_core) begin
      select_part_mask[part_core_index] = 1'b1;
      read_value[CL2_PART_MASK_W-1:0]   = part_mask_q[part_core_index];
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
        CL2_REG_ERR_INFO: begin
          read_value[CL2_ERR_INFO_VALID] = log_valid_q;
          read_value[CL2_ERR_INFO_TYPE_LSB+:CL2_ERR_INFO_TYPE_W] = log_type_q;
          read_value[CL2_ERR_INFO_SYNDROME_LSB+:CL2_ERR_INFO_SYNDROME_W] = log_syndrome_q;
          read_value[CL2_ERR_INFO_BANK_LSB+:CL2_ERR_INFO_BANK_W] = log_bank_q;
          read_only = 1'b1;
        end
        CL2_REG_ERR_ADDR_LO: begin
          read_value = {log_line_q[DATA_W-CL2_OFFSET_W-1:0], {CL2_OFFSET_W{1'b0}}};
          read_only  = 1'b1;
        end
        CL2_REG_ERR_ADDR_HI: begin
          read_value[CL2_ERR_ADDR_HI_W-1:0] = log_line_q[CL2_LA_W-1:DATA_W-CL2_OFFSET_W];
          read_only = 1'b1;
        end
        CL2_REG_ERR_CLEAR: begin
          select_err_clear = 1'b1;
        end
        CL2_REG_CNT_ECC_CORR: begin
          read_value = counter_q[CNT_ECC_CORR];
          select_counter[CNT_ECC_CORR] = 1'b1;
        end
        CL2_REG_CNT_ECC_UNCORR: begin
          read_value = counter_q[CNT_ECC_UNCORR];
          select_counter[CNT_ECC_UNCORR] = 1'b1;
        end
        CL2_REG_CNT_BUS_ERR: begin
          read_value = counter_q[CNT_BUS_ERR];
          select_counter[CNT_BUS_ERR] = 1'b1;
        end
        CL2_REG_CNT_PROTO_ERR: begin
          read_value = counter_q[CNT_PROTO_ERR];
          select_counter[CNT_PROTO_ERR] = 1'b1;
        end
        default: begin
          mapped = 1'b0;
        end
      endcase
    end
  end

  // APB RESPONSE
  // An access phase whose setup phase fell inside reset has no registered
  // read data yet, so it gets one wait state while the data is registered.
  wire setup = apb_psel && !apb_penable;
  wire access = apb_psel && apb_penable;
  reg setup_seen_q;
  wire late_access = access && !setup_seen_q;
  wire capture = setup || late_access;
  wire write_ok = access && apb_pready && apb_pwrite && mapped && !read_only;
  reg [DATA_W-1:0] prdata_q;
  reg pslverr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_seen_q <= 1'b0;
      prdata_q     <= {DATA_W{1'b0}};
      pslverr_q    <= 1'b0;
    end else begin
      setup_seen_q <= capture || (setup_seen_q && !(access && apb_pready));
      prdata_q     <= (capture && !apb_pwrite) ? read_value : {DATA_W{1'b0}};
      pslverr_q    <= capture && (!mapped || (apb_pwrite && read_only));
    end
  end

  assign apb_prdata  = prdata_q;
  assign apb_pslverr = pslverr_q && apb_pready;
  assign apb_pready  = rst_n && !late_access;

  // BYTE LANES
  reg [DATA_W-1:0] lane_mask;

  always @* begin : lane_expand
    integer lane;
    for (lane = 0; lane < STRB_W; lane = lane + 1) begin
      lane_mask[lane*8+:8] = {8{apb_pstrb[lane]}};
    end
  end

  wire [DATA_W-1:0] write_bits = apb_pwdata & lane_mask;

  // EVENT INPUT REGISTERS
  reg [BANKS-1:0] bank_event_q;
  reg [BANKS*CL2_ERR_TYPE_W-1:0] bank_type_q;
  reg [BANKS*CL2_LA_W-1:0] bank_line_q;
  reg [BANKS*CL2_SYNDROME_W-1:0] bank_syndrome_q;
  reg [PORTS-1:0] axm_event_q;
  reg [PORTS*CL2_LA_W-1:0] axm_line_q;
  reg [PORTS*CL2_BANK_ID_W-1:0] axm_bank_q;
  reg [EVENT_W-1:0] event_count_q[0:COUNTERS-1];
  reg [EVENT_W-1:0] event_count[0:COUNTERS-1];

  always @* begin : event_tally
    integer source;
    integer kind;
    for (kind = 0; kind < COUNTERS; kind = kind + 1) begin
      event_count[kind] = {EVENT_W{1'b0}};
    end
    for (source = 0; source < BANKS; source = source + 1) begin
      if (bank_err_valid[source]) begin
        case (bank_err_type[source*CL2_ERR_TYPE_W+:CL2_ERR_TYPE_W])
          CL2_ERR_ECC_CORR: event_count[CNT_ECC_CORR] = event_count[CNT_ECC_CORR] + 1'b1;
          CL2_ERR_ECC_UNCORR: event_count[CNT_ECC_UNCORR] = event_count[CNT_ECC_UNCORR] + 1'b1;
          CL2_ERR_FILL_BUS, CL2_ERR_WB_BUS:
          event_count[CNT_BUS_ERR] = event_count[CNT_BUS_ERR] + 1'b1;
          CL2_ERR_PROTOCOL: event_count[CNT_PROTO_ERR] = event_count[CNT_PROTO_ERR] + 1'b1;
          default: ;
        endcase
      end
    end
    for (source = 0; source < PORTS; source = source + 1) begin
      if (axm_err_valid[source]) begin
        event_count[CNT_BUS_ERR] = event_count[CNT_BUS_ERR] + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin : event_capture
    integer kind;
    if (!rst_n) begin
      bank_event_q <= {BANKS{1'b0}};
      axm_event_q  <= {PORTS{1'b0}};
      for (kind = 0; kind < COUNTERS; kind = kind + 1) begin
        event_count_q[kind] <= {EVENT_W{1'b0}};
      end
    end else begin
      bank_event_q <= bank_err_valid;
      axm_event_q  <= axm_err_valid;
      for (kind = 0; kind < COUNTERS; kind = kind + 1) begin
        event_count_q[kind] <= event_count[kind];
      end
    end
  end

  always @(posedge clk) begin
    bank_type_q     <= bank_err_type;
    bank_line_q     <= bank_err_line;
    bank_syndrome_q <= bank_err_syndrome;
    axm_line_q      <= axm_err_line;
    axm_bank_q      <= axm_err_bank;
  end

  // EVENT DECODE
  // Among events in one cycle the lowest bank is logged, and on a tie the
  // lower type. A write error of a bank is reported by its AXI master.
  reg [CL2_INT_W-1:0] int_set;
  reg log_hit;
  reg [CL2_ERR_TYPE_W-1:0] log_type;
  reg [CL2_SYNDROME_W-1:0] log_syndrome;
  reg [CL2_BANK_ID_W-1:0] log_bank;
  reg [CL2_LA_W-1:0] log_line;

  always @* begin : event_decode
    integer source;
    integer port;
    reg [CL2_ERR_TYPE_W-1:0] kind;
    reg axm_hit;
    reg bank_hit;
    reg [CL2_LA_W-1:0] axm_line;
    int_set      = {CL2_INT_W{1'b0}};
    log_hit      = 1'b0;
    log_type     = CL2_ERR_NONE;
    log_syndrome = {CL2_SYNDROME_W{1'b0}};
    log_bank     = {CL2_BANK_ID_W{1'b0}};
    log_line     = {CL2_LA_W{1'b0}};
    for (port = 0; port < PORTS; port = port + 1) begin
      if (axm_event_q[port]) begin
        int_set[CL2_INT_WB_BUS] = 1'b1;
      end
    end
    for (source = 0; source < BANKS; source = source + 1) begin
      kind = bank_type_q[source*CL2_ERR_TYPE_W+:CL2_ERR_TYPE_W];
      if (bank_event_q[source] && (kind != CL2_ERR_NONE) && (kind <= CL2_ERR_PROTOCOL)) begin
        int_set[kind-1'b1] = 1'b1;
      end
    end
    for (source = BANKS - 1; source >= 0; source = source - 1) begin
      axm_hit  = 1'b0;
      axm_line = {CL2_LA_W{1'b0}};
      for (port = PORTS - 1; port >= 0; port = port - 1) begin
        if (axm_event_q[port]
            && (axm_bank_q[port*CL2_BANK_ID_W+:CL2_BANK_ID_W] == source[CL2_BANK_ID_W-1:0])) begin
          axm_hit  = 1'b1;
          axm_line = axm_line_q[port*CL2_LA_W+:CL2_LA_W];
        end
      end
      kind = bank_type_q[source*CL2_ERR_TYPE_W+:CL2_ERR_TYPE_W];
      bank_hit = bank_event_q[source] && (kind != CL2_ERR_NONE) && (kind <= CL2_ERR_PROTOCOL);
      if (bank_hit && (!axm_hit || (kind <= CL2_ERR_WB_BUS))) begin
        log_hit      = 1'b1;
        log_type     = kind;
        log_syndrome = bank_syndrome_q[source*CL2_SYNDROME_W+:CL2_SYNDROME_W];
        log_bank     = source[CL2_BANK_ID_W-1:0];
        log_line     = bank_line_q[source*CL2_LA_W+:CL2_LA_W];
      end else if (axm_hit) begin
        log_hit      = 1'b1;
        log_type     = CL2_ERR_WB_BUS;
        log_syndrome = {CL2_SYNDROME_W{1'b0}};
        log_bank     = source[CL2_BANK_ID_W-1:0];
        log_line     = axm_line;
      end
    end
  end

  // INTERRUPTS
  // A new event wins over a write-1-to-clear in the same cycle, so no event
  // is lost.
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

  // ERROR LOG
  // An error in the cycle that ERR_CLEAR is written is logged.
  wire log_clear = write_ok && select_err_clear && write_bits[CL2_ERR_CLEAR_VALID];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid_q    <= 1'b0;
      log_type_q     <= CL2_ERR_NONE;
      log_syndrome_q <= {CL2_SYNDROME_W{1'b0}};
      log_bank_q     <= {CL2_BANK_ID_W{1'b0}};
      log_line_q     <= {CL2_LA_W{1'b0}};
    end else if (log_hit && (!log_valid_q || log_clear)) begin
      log_valid_q    <= 1'b1;
      log_type_q     <= log_type;
      log_syndrome_q <= log_syndrome;
      log_bank_q     <= log_bank;
      log_line_q     <= log_line;
    end else if (log_clear) begin
      log_valid_q <= 1'b0;
    end
  end

  // ERROR COUNTERS
  // A write sets the counter and drops the events counted in that cycle.
  always @(posedge clk or negedge rst_n) begin : counter_update
    integer kind;
    reg [CL2_CNT_W:0] sum;
    if (!rst_n) begin
      for (kind = 0; kind < COUNTERS; kind = kind + 1) begin
        counter_q[kind] <= {CL2_CNT_W{1'b0}};
      end
    end else begin
      for (kind = 0; kind < COUNTERS; kind = kind + 1) begin
        sum = {1'b0, counter_q[kind]} + {{(CL2_CNT_W + 1 - EVENT_W) {1'b0}}, event_count_q[kind]};
        if (write_ok && select_counter[kind]) begin
          counter_q[kind] <= (counter_q[kind] & ~lane_mask) | write_bits;
        end else if (sum[CL2_CNT_W]) begin
          counter_q[kind] <= {CL2_CNT_W{1'b1}};
        end else begin
          counter_q[kind] <= sum[CL2_CNT_W-1:0];
        end
      end
    end
  end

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

  // INIT DONE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= &bank_init_done;
    end
  end

  assign ctl_init_done = init_done_q;

endmodule
