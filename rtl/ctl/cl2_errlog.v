// Error log, error counters and the count of events left out of the log.
module cl2_errlog #(
    parameter integer BANKS = 4
) (
    clk,
    rst_n,
    ctl_reg_addr,
    ctl_reg_pwrite,
    ctl_reg_wdata,
    ctl_reg_wmask,
    ctl_reg_write,
    elg_reg_rdata,
    elg_reg_hit,
    elg_reg_err,
    elg_int_set,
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
  localparam integer SOURCES = BANKS * CL2_ERR_PORTS;
  localparam integer EVENT_W = $clog2(SOURCES + PORTS + 1);  // events in one cycle
  localparam integer CNT_ECC_CORR = 0;
  localparam integer CNT_ECC_UNCORR = 1;
  localparam integer CNT_BUS_ERR = 2;
  localparam integer CNT_PROTO_ERR = 3;
  localparam integer COUNTERS = 4;

  // PORTS
  input wire clk;
  input wire rst_n;

  input wire [CL2_APB_ADDR_W-1:0] ctl_reg_addr;
  input wire ctl_reg_pwrite;
  input wire [DATA_W-1:0] ctl_reg_wdata;
  input wire [DATA_W-1:0] ctl_reg_wmask;
  input wire ctl_reg_write;
  output reg [DATA_W-1:0] elg_reg_rdata;
  output reg elg_reg_hit;
  output wire elg_reg_err;
  output reg [CL2_INT_ERR_W-1:0] elg_int_set;

  input wire [SOURCES-1:0] bank_err_valid;
  input wire [SOURCES*CL2_ERR_TYPE_W-1:0] bank_err_type;
  input wire [SOURCES*CL2_LA_W-1:0] bank_err_line;
  input wire [SOURCES*CL2_SYNDROME_W-1:0] bank_err_syndrome;
  input wire [PORTS-1:0] axm_err_valid;
  input wire [PORTS*CL2_LA_W-1:0] axm_err_line;
  input wire [PORTS*CL2_BANK_ID_W-1:0] axm_err_bank;

  reg log_valid_q;
  reg [CL2_ERR_TYPE_W-1:0] log_type_q;
  reg [CL2_SYNDROME_W-1:0] log_syndrome_q;
  reg [CL2_BANK_ID_W-1:0] log_bank_q;
  reg [CL2_LA_W-1:0] log_line_q;
  reg [CL2_CNT_W-1:0] counter_q[0:COUNTERS-1];
  reg [CL2_CNT_W-1:0] overflow_q;

  // REGISTER DECODE
  reg read_only;
  reg select_err_clear;
  reg select_overflow;
  reg [COUNTERS-1:0] select_counter;

  always @* begin
    elg_reg_rdata    = {DATA_W{1'b0}};
    elg_reg_hit      = 1'b1;
    read_only        = 1'b0;
    select_err_clear = 1'b0;
    select_overflow  = 1'b0;
    select_counter   = {COUNTERS{1'b0}};
    case (ctl_reg_addr)
      CL2_REG_ERR_INFO: begin
        elg_reg_rdata[CL2_ERR_INFO_VALID] = log_valid_q;
        elg_reg_rdata[CL2_ERR_INFO_TYPE_LSB+:CL2_ERR_INFO_TYPE_W] = log_type_q;
        elg_reg_rdata[CL2_ERR_INFO_SYNDROME_LSB+:CL2_ERR_INFO_SYNDROME_W] = log_syndrome_q;
        elg_reg_rdata[CL2_ERR_INFO_BANK_LSB+:CL2_ERR_INFO_BANK_W] = log_bank_q;
        read_only = 1'b1;
      end
      CL2_REG_ERR_ADDR_LO: begin
        elg_reg_rdata = {log_line_q[DATA_W-CL2_OFFSET_W-1:0], {CL2_OFFSET_W{1'b0}}};
        read_only = 1'b1;
      end
      CL2_REG_ERR_ADDR_HI: begin
        elg_reg_rdata[CL2_ERR_ADDR_HI_W-1:0] = log_line_q[CL2_LA_W-1:DATA_W-CL2_OFFSET_W];
        read_only = 1'b1;
      end
      CL2_REG_ERR_CLEAR: begin
        select_err_clear = 1'b1;
      end
      CL2_REG_CNT_ECC_CORR: begin
        elg_reg_rdata = counter_q[CNT_ECC_CORR];
        select_counter[CNT_ECC_CORR] = 1'b1;
      end
      CL2_REG_CNT_ECC_UNCORR: begin
        elg_reg_rdata = counter_q[CNT_ECC_UNCORR];
        select_counter[CNT_ECC_UNCORR] = 1'b1;
      end
      CL2_REG_CNT_BUS_ERR: begin
        elg_reg_rdata = counter_q[CNT_BUS_ERR];
        select_counter[CNT_BUS_ERR] = 1'b1;
      end
      CL2_REG_CNT_PROTO_ERR: begin
        elg_reg_rdata = counter_q[CNT_PROTO_ERR];
        select_counter[CNT_PROTO_ERR] = 1'b1;
      end
      CL2_REG_ERR_OVERFLOW: begin
        elg_reg_rdata   = overflow_q;
        select_overflow = 1'b1;
      end
      default: begin
        elg_reg_hit = 1'b0;
      end
    endcase
  end

  assign elg_reg_err = elg_reg_hit && read_only && ctl_reg_pwrite;

  wire [DATA_W-1:0] write_bits = ctl_reg_wdata & ctl_reg_wmask;
  wire log_clear = ctl_reg_write && select_err_clear && write_bits[CL2_ERR_CLEAR_VALID];

  // EVENT TALLY
  // Counted straight from the bank and master output registers and
  // registered here, so the counters add at most BANKS * CL2_ERR_PORTS +
  // PORTS in one cycle.
  reg [EVENT_W-1:0] event_count[0:COUNTERS-1];
  reg [EVENT_W-1:0] event_total;
  reg [EVENT_W-1:0] event_count_q[0:COUNTERS-1];
  reg [EVENT_W-1:0] event_total_q;
  wire [EVENT_W-1:0] event_extra = event_total_q - 1'b1;  // all but the logged one

  always @* begin : event_tally
    integer source;
    integer kind;
    for (kind = 0; kind < COUNTERS; kind = kind + 1) begin
      event_count[kind] = {EVENT_W{1'b0}};
    end
    for (source = 0; source < SOURCES; source = source + 1) begin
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

    // The total is counted from the inputs beside the kinds, because a sum
    // of the four kind counts is too deep for the input path.
    event_total = {EVENT_W{1'b0}};
    for (source = 0; source < SOURCES; source = source + 1) begin
      if (bank_err_valid[source]
          && (bank_err_type[source*CL2_ERR_TYPE_W+:CL2_ERR_TYPE_W] != CL2_ERR_NONE)
          && (bank_err_type[source*CL2_ERR_TYPE_W+:CL2_ERR_TYPE_W] <= CL2_ERR_PROTOCOL)) begin
        event_total = event_total + 1'b1;
      end
    end
    for (source = 0; source < PORTS; source = source + 1) begin
      if (axm_err_valid[source]) begin
        event_total = event_total + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin : event_capture
    integer kind;
    if (!rst_n) begin
      for (kind = 0; kind < COUNTERS; kind = kind + 1) begin
        event_count_q[kind] <= {EVENT_W{1'b0}};
      end
      event_total_q <= {EVENT_W{1'b0}};
    end else begin
      for (kind = 0; kind < COUNTERS; kind = kind + 1) begin
        event_count_q[kind] <= event_count[kind];
      end
      event_total_q <= event_total;
    end
  end

  // EVENT INPUT REGISTERS
  reg [SOURCES-1:0] bank_event_q;
  reg [SOURCES*CL2_ERR_TYPE_W-1:0] bank_type_q;
  reg [SOURCES*CL2_LA_W-1:0] bank_line_q;
  reg [SOURCES*CL2_SYNDROME_W-1:0] bank_syndrome_q;
  reg [PORTS-1:0] axm_event_q;
  reg [PORTS*CL2_LA_W-1:0] axm_line_q;
  reg [PORTS*CL2_BANK_ID_W-1:0] axm_bank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_event_q <= {SOURCES{1'b0}};
      axm_event_q  <= {PORTS{1'b0}};
    end else begin
      bank_event_q <= bank_err_valid;
      axm_event_q  <= axm_err_valid;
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
  // Among the events of one cycle the lowest bank is logged, then the lower
  // type, then the lower port. A write error of a bank is reported by its
  // AXI master and ranks as that bank's writeback bus error.
  reg log_hit;
  reg [CL2_ERR_TYPE_W-1:0] log_type;
  reg [CL2_SYNDROME_W-1:0] log_syndrome;
  reg [CL2_BANK_ID_W-1:0] log_bank;
  reg [CL2_LA_W-1:0] log_line;

  always @* begin : event_decode
    integer bank;
    integer port;
    integer slot;
    reg [CL2_ERR_TYPE_W-1:0] kind;
    reg found;
    reg [CL2_ERR_TYPE_W-1:0] best_type;
    reg [CL2_SYNDROME_W-1:0] best_syndrome;
    reg [CL2_LA_W-1:0] best_line;
    elg_int_set  = {CL2_INT_ERR_W{1'b0}};
    log_hit      = 1'b0;
    log_type     = CL2_ERR_NONE;
    log_syndrome = {CL2_SYNDROME_W{1'b0}};
    log_bank     = {CL2_BANK_ID_W{1'b0}};
    log_line     = {CL2_LA_W{1'b0}};

    // Interrupt bits
    for (port = 0; port < PORTS; port = port + 1) begin
      if (axm_event_q[port]) begin
        elg_int_set[CL2_INT_WB_BUS] = 1'b1;
      end
    end
    for (slot = 0; slot < SOURCES; slot = slot + 1) begin
      kind = bank_type_q[slot*CL2_ERR_TYPE_W+:CL2_ERR_TYPE_W];
      if (bank_event_q[slot] && (kind != CL2_ERR_NONE) && (kind <= CL2_ERR_PROTOCOL)) begin
        elg_int_set[kind-1'b1] = 1'b1;
      end
    end

    // Log candidate
    for (bank = BANKS - 1; bank >= 0; bank = bank - 1) begin
      found         = 1'b0;
      best_type     = CL2_ERR_NONE;
      best_syndrome = {CL2_SYNDROME_W{1'b0}};
      best_line     = {CL2_LA_W{1'b0}};
      for (port = PORTS - 1; port >= 0; port = port - 1) begin
        if (axm_event_q[port]
            && (axm_bank_q[port*CL2_BANK_ID_W+:CL2_BANK_ID_W] == bank[CL2_BANK_ID_W-1:0])) begin
          found         = 1'b1;
          best_type     = CL2_ERR_WB_BUS;
          best_syndrome = {CL2_SYNDROME_W{1'b0}};
          best_line     = axm_line_q[port*CL2_LA_W+:CL2_LA_W];
        end
      end
      for (port = CL2_ERR_PORTS - 1; port >= 0; port = port - 1) begin
        slot = bank * CL2_ERR_PORTS + port;
        kind = bank_type_q[slot*CL2_ERR_TYPE_W+:CL2_ERR_TYPE_W];
        if (bank_event_q[slot] && (kind != CL2_ERR_NONE) && (kind <= CL2_ERR_PROTOCOL)
            && (!found || (kind <= best_type))) begin
          found         = 1'b1;
          best_type     = kind;
          best_syndrome = bank_syndrome_q[slot*CL2_SYNDROME_W+:CL2_SYNDROME_W];
          best_line     = bank_line_q[slot*CL2_LA_W+:CL2_LA_W];
        end
      end
      if (found) begin
        log_hit      = 1'b1;
        log_type     = best_type;
        log_syndrome = best_syndrome;
        log_bank     = bank[CL2_BANK_ID_W-1:0];
        log_line     = best_line;
      end
    end
  end

  // ERROR LOG
  // An error in the cycle that ERR_CLEAR is written is logged.
  wire log_take = log_hit && (!log_valid_q || log_clear);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid_q    <= 1'b0;
      log_type_q     <= CL2_ERR_NONE;
      log_syndrome_q <= {CL2_SYNDROME_W{1'b0}};
      log_bank_q     <= {CL2_BANK_ID_W{1'b0}};
      log_line_q     <= {CL2_LA_W{1'b0}};
    end else if (log_take) begin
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
  // Every event that is not logged adds to the overflow count. Both overflow
  // sums are formed before log_take picks one, because log_take follows the
  // APB decode and arrives late.
  always @(posedge clk or negedge rst_n) begin : counter_update
    integer kind;
    reg [CL2_CNT_W:0] sum;
    reg [CL2_CNT_W:0] overflow_all;
    reg [CL2_CNT_W:0] overflow_extra;
    if (!rst_n) begin
      for (kind = 0; kind < COUNTERS; kind = kind + 1) begin
        counter_q[kind] <= {CL2_CNT_W{1'b0}};
      end
      overflow_q <= {CL2_CNT_W{1'b0}};
    end else begin
      for (kind = 0; kind < COUNTERS; kind = kind + 1) begin
        sum = {1'b0, counter_q[kind]} + {{(CL2_CNT_W + 1 - EVENT_W) {1'b0}}, event_count_q[kind]};
        if (ctl_reg_write && select_counter[kind]) begin
          counter_q[kind] <= (counter_q[kind] & ~ctl_reg_wmask) | write_bits;
        end else if (sum[CL2_CNT_W]) begin
          counter_q[kind] <= {CL2_CNT_W{1'b1}};
        end else begin
          counter_q[kind] <= sum[CL2_CNT_W-1:0];
        end
      end
      overflow_all = {1'b0, overflow_q} + {{(CL2_CNT_W + 1 - EVENT_W) {1'b0}}, event_total_q};
      overflow_extra = {1'b0, overflow_q} + {{(CL2_CNT_W + 1 - EVENT_W) {1'b0}}, event_extra};
      if (ctl_reg_write && select_overflow) begin
        overflow_q <= (overflow_q & ~ctl_reg_wmask) | write_bits;
      end else if (log_take) begin
        overflow_q <= overflow_extra[CL2_CNT_W] ? {CL2_CNT_W{1'b1}} : overflow_extra[CL2_CNT_W-1:0];
      end else begin
        overflow_q <= overflow_all[CL2_CNT_W] ? {CL2_CNT_W{1'b1}} : overflow_all[CL2_CNT_W-1:0];
      end
    end
  end

endmodule
