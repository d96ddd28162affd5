// Performance counters for bank events, core requests and AXI handshakes.
module cl2_perf #(
    parameter integer BANKS        = 4,
    parameter integer HAS_PREFETCH = 1,
    parameter integer HAS_ECC      = 1,
    parameter integer HAS_COUNTERS = 1
) (
    clk,
    rst_n,
    ctl_reg_addr,
    ctl_reg_pwrite,
    ctl_reg_wdata,
    ctl_reg_wmask,
    ctl_reg_capture,
    ctl_reg_write,
    prf_reg_rdata,
    prf_reg_hit,
    bank_perf_event,
    adp_req_event,
    axm_ar_event,
    axm_aw_event
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are unused here
  `include "cl2_defs.vh"
  `include "cl2_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // CONSTANTS
  // Counter slots: bank b event e at 16*b+e, core c at 64+c, AXI port p
  // reads at 72+2*p and writes at 73+2*p.
  localparam integer PORTS = 2;  // AXI master ports
  localparam integer DATA_W = CL2_APB_DATA_W;
  localparam integer MAX_BANKS = 4;
  localparam integer EVENT_SLOTS = 16;  // slots per bank, CL2_PEV_N used
  localparam integer EVENT_SLOT_W = 4;
  localparam integer CORE_SLOT = MAX_BANKS * EVENT_SLOTS;
  localparam integer AXI_SLOT = CORE_SLOT + CL2_NCORE;
  localparam integer SLOTS = AXI_SLOT + 2 * PORTS;
  localparam integer SLOT_W = 7;
  localparam integer LOW_W = CL2_PERF_LOW_W;
  localparam integer HIGH_W = CL2_PERF_CNT_W - CL2_PERF_LOW_W;
  localparam integer CORE_BASE_W = 6;  // 0x480 to 0x4BF
  localparam integer AXI_BASE_W = 5;  // 0x4C0 to 0x4DF
  localparam integer BANK_BASE_W = 9;  // 0x600 to 0x7FF
  localparam integer HALF_BIT = 2;  // high half at +4
  localparam integer SLOT_LSB = 3;
  localparam integer AXI_INDEX_W = 2;  // port and direction
  localparam integer BANK_INDEX_W = 2;

  // PORTS
  /* verilator lint_off UNUSEDSIGNAL */  // nothing is clocked without HAS_COUNTERS
  input wire clk;
  input wire rst_n;
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */  // word address, bits 1:0 are zero
  input wire [CL2_APB_ADDR_W-1:0] ctl_reg_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // nothing is registered without HAS_COUNTERS
  input wire ctl_reg_pwrite;
  input wire [DATA_W-1:0] ctl_reg_wdata;
  input wire [DATA_W-1:0] ctl_reg_wmask;
  input wire ctl_reg_capture;  // setup phase, the decode is registered
  input wire ctl_reg_write;  // last cycle of the write captured before
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [DATA_W-1:0] prf_reg_rdata;  // read of the access captured in the cycle before
  output reg prf_reg_hit;

  input wire [BANKS*CL2_PEV_N-1:0] bank_perf_event;
  input wire [CL2_NCORE-1:0] adp_req_event;
  input wire [PORTS-1:0] axm_ar_event;
  input wire [PORTS-1:0] axm_aw_event;

  // Bank slots that are not built: banks above BANKS, the three unused
  // event numbers, and the ECC and prefetch events of a build without them.
  function slot_built;
    input integer slot;
    integer bank;
    integer event_index;
    begin
      bank        = slot / EVENT_SLOTS;
      event_index = slot % EVENT_SLOTS;
      if (HAS_COUNTERS == 0) begin
        slot_built = 1'b0;
      end else if (slot >= CORE_SLOT) begin
        slot_built = 1'b1;
      end else if ((bank >= BANKS) || (event_index >= CL2_PEV_N)) begin
        slot_built = 1'b0;
      end else if ((HAS_ECC == 0)
          && ((event_index == CL2_PEV_ECC_CORR) || (event_index == CL2_PEV_ECC_UNCORR))) begin
        slot_built = 1'b0;
      end else if ((HAS_PREFETCH == 0)
          && ((event_index == CL2_PEV_PF_ISSUE) || (event_index == CL2_PEV_PF_USEFUL))) begin
        slot_built = 1'b0;
      end else begin
        slot_built = 1'b1;
      end
    end
  endfunction

  // EVENTS BY SLOT
  /* verilator lint_off UNUSEDSIGNAL */  // slots that are not built
  wire [SLOTS-1:0] slot_event;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin : g_event
      if (slot_index >= AXI_SLOT) begin : g_axi
        localparam integer PORT = (slot_index - AXI_SLOT) / 2;
        if ((slot_index - AXI_SLOT) % 2 == 0) begin : g_read
          assign slot_event[slot_index] = axm_ar_event[PORT];
        end else begin : g_write
          assign slot_event[slot_index] = axm_aw_event[PORT];
        end
      end else if (slot_index >= CORE_SLOT) begin : g_core
        assign slot_event[slot_index] = adp_req_event[slot_index-CORE_SLOT];
      end else if (((slot_index / EVENT_SLOTS) < BANKS)
          && ((slot_index % EVENT_SLOTS) < CL2_PEV_N)) begin : g_bank
        assign slot_event[slot_index] =
            bank_perf_event[(slot_index/EVENT_SLOTS)*CL2_PEV_N+(slot_index%EVENT_SLOTS)];
      end else begin : g_none
        assign slot_event[slot_index] = 1'b0;
      end
    end
  endgenerate

  // REGISTER DECODE
  // The setup phase decodes the address for PSLVERR only. The counters, the
  // snapshot and PERF_CTRL see the decode registered at the end of the
  // setup phase, so no APB input reaches them in the same cycle.
  localparam [CL2_APB_ADDR_W-1:0] CORE_BASE = CL2_REG_PERF_CORE_REQ;
  localparam [CL2_APB_ADDR_W-1:0] AXI_BASE = CL2_REG_PERF_AXI;
  localparam [CL2_APB_ADDR_W-1:0] BANK_BASE = CL2_REG_PERF_BANK;

  reg select_ctrl;
  reg select_counter;
  /* verilator lint_off UNUSEDSIGNAL */  // registered only with HAS_COUNTERS
  reg [SLOT_W-1:0] read_slot;
  wire high_half = ctl_reg_addr[HALF_BIT];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EVENT_SLOT_W-1:0] bank_event_index = ctl_reg_addr[SLOT_LSB+:EVENT_SLOT_W];

  always @* begin
    select_ctrl    = 1'b0;
    select_counter = 1'b0;
    read_slot      = {SLOT_W{1'b0}};
    if (ctl_reg_addr == CL2_REG_PERF_CTRL) begin
      select_ctrl = 1'b1;
    end else if (ctl_reg_addr[CL2_APB_ADDR_W-1:CORE_BASE_W]
        == CORE_BASE[CL2_APB_ADDR_W-1:CORE_BASE_W]) begin
      select_counter = 1'b1;
      read_slot = CORE_SLOT[SLOT_W-1:0] + {{(SLOT_W - CL2_CORE_W) {1'b0}}, ctl_reg_addr[SLOT_LSB+:CL2_CORE_W]};
    end else if (ctl_reg_addr[CL2_APB_ADDR_W-1:AXI_BASE_W]
        == AXI_BASE[CL2_APB_ADDR_W-1:AXI_BASE_W]) begin
      select_counter = 1'b1;
      read_slot = AXI_SLOT[SLOT_W-1:0] + {{(SLOT_W - AXI_INDEX_W) {1'b0}}, ctl_reg_addr[SLOT_LSB+:AXI_INDEX_W]};
    end else if (ctl_reg_addr[CL2_APB_ADDR_W-1:BANK_BASE_W]
        == BANK_BASE[CL2_APB_ADDR_W-1:BANK_BASE_W]) begin
      select_counter = bank_event_index < CL2_PEV_N[EVENT_SLOT_W-1:0];
      read_slot = {1'b0, ctl_reg_addr[BANK_BASE_W-BANK_INDEX_W+:BANK_INDEX_W], bank_event_index};
    end
    prf_reg_hit = select_ctrl || select_counter;
  end

  /* verilator lint_off UNUSEDSIGNAL */  // nothing is decoded without HAS_COUNTERS
  wire decoded;  // access captured in the cycle before
  wire decoded_write;
  wire decoded_ctrl;
  wire decoded_counter;
  wire decoded_high;
  wire [SLOT_W-1:0] decoded_slot;
  wire [DATA_W-1:0] write_bits;
  wire [DATA_W-1:0] write_mask;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (HAS_COUNTERS != 0) begin : g_decode
      reg decoded_q;
      reg write_q;
      reg ctrl_q;
      reg counter_q;
      reg high_half_q;
      reg [SLOT_W-1:0] slot_q;
      reg [DATA_W-1:0] write_bits_q;
      reg [DATA_W-1:0] write_mask_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          decoded_q   <= 1'b0;
          write_q     <= 1'b0;
          ctrl_q      <= 1'b0;
          counter_q   <= 1'b0;
          high_half_q <= 1'b0;
          slot_q      <= {SLOT_W{1'b0}};
        end else begin
          decoded_q <= ctl_reg_capture;
          if (ctl_reg_capture) begin
            write_q     <= ctl_reg_pwrite;
            ctrl_q      <= select_ctrl;
            counter_q   <= select_counter;
            high_half_q <= high_half;
            slot_q      <= read_slot;
          end
        end
      end

      always @(posedge clk) begin
        if (ctl_reg_capture) begin
          write_bits_q <= ctl_reg_wdata & ctl_reg_wmask;
          write_mask_q <= ctl_reg_wmask;
        end
      end

      assign decoded         = decoded_q;
      assign decoded_write   = write_q;
      assign decoded_ctrl    = ctrl_q;
      assign decoded_counter = counter_q;
      assign decoded_high    = high_half_q;
      assign decoded_slot    = slot_q;
      assign write_bits      = write_bits_q;
      assign write_mask      = write_mask_q;
    end else begin : g_no_decode
      assign decoded         = 1'b0;
      assign decoded_write   = 1'b0;
      assign decoded_ctrl    = 1'b0;
      assign decoded_counter = 1'b0;
      assign decoded_high    = 1'b0;
      assign decoded_slot    = {SLOT_W{1'b0}};
      assign write_bits      = {DATA_W{1'b0}};
      assign write_mask      = {DATA_W{1'b0}};
    end
  endgenerate

  // A read is served in the cycle after its setup phase, which for the
  // counter offsets is the wait state. A write lands in its last cycle.
  /* verilator lint_off UNUSEDSIGNAL */  // no counter is written without HAS_COUNTERS
  wire read_stage = decoded && !decoded_write;
  wire write_counter = ctl_reg_write && decoded_counter;
  wire write_ctrl = ctl_reg_write && decoded_ctrl;
  wire clear;
  /* verilator lint_on UNUSEDSIGNAL */

  // CONTROL
  // CLEAR zeroes every counter at the end of the write and reads 0.
  wire freeze;
  wire [SLOTS*LOW_W-1:0] low_flat;
  wire [SLOTS*HIGH_W-1:0] high_flat;

  generate
    if (HAS_COUNTERS != 0) begin : g_ctrl
      reg freeze_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          freeze_q <= 1'b0;
        end else if (write_ctrl && write_mask[CL2_PERF_CTRL_FREEZE]) begin
          freeze_q <= write_bits[CL2_PERF_CTRL_FREEZE];
        end
      end

      assign freeze = freeze_q;
      assign clear  = write_ctrl && write_bits[CL2_PERF_CTRL_CLEAR];
    end else begin : g_no_ctrl
      assign freeze = 1'b0;
      assign clear  = 1'b0;
    end
  endgenerate

  // COUNTERS
  // Each counter counts a registered event into its low 32 bits, and the
  // carry out of those bits is registered and added to the high 16 bits a
  // cycle later. The count at any time is {high + carry, low}, which is what
  // a read returns. A write to a half drops the counter's event of that
  // cycle, and a write to the high half also drops a pending carry.
  generate
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin : g_counter
      if (slot_built(slot_index)) begin : g_built
        reg event_q;
        reg [LOW_W-1:0] low_q;
        reg carry_q;
        reg [HIGH_W-1:0] high_q;
        wire write_this = write_counter && (decoded_slot == slot_index[SLOT_W-1:0]);
        wire write_low = write_this && !decoded_high;
        wire write_high = write_this && decoded_high;
        wire count = event_q && !freeze && !write_this;
        wire [LOW_W:0] low_next = {1'b0, low_q} + 1'b1;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            event_q <= 1'b0;
            low_q   <= {LOW_W{1'b0}};
            carry_q <= 1'b0;
            high_q  <= {HIGH_W{1'b0}};
          end else begin
            event_q <= slot_event[slot_index];
            if (clear) begin
              low_q   <= {LOW_W{1'b0}};
              carry_q <= 1'b0;
              high_q  <= {HIGH_W{1'b0}};
            end else begin
              if (write_low) begin
                low_q <= (low_q & ~write_mask) | write_bits;
              end else if (count) begin
                low_q <= low_next[LOW_W-1:0];
              end
              carry_q <= count && low_next[LOW_W];
              if (write_high) begin
                high_q <= (high_q & ~write_mask[HIGH_W-1:0]) | write_bits[HIGH_W-1:0];
              end else begin
                high_q <= high_q + {{(HIGH_W - 1) {1'b0}}, carry_q};
              end
            end
          end
        end

        assign low_flat[slot_index*LOW_W+:LOW_W]    = low_q;
        assign high_flat[slot_index*HIGH_W+:HIGH_W] = high_q + {{(HIGH_W - 1) {1'b0}}, carry_q};
      end else begin : g_absent
        assign low_flat[slot_index*LOW_W+:LOW_W]    = {LOW_W{1'b0}};
        assign high_flat[slot_index*HIGH_W+:HIGH_W] = {HIGH_W{1'b0}};
      end
    end
  endgenerate

  // READ AND SNAPSHOT
  // A read of a low half keeps the high half of the same count. A read of
  // that high half right after it returns the kept value, so the two halves
  // come from one cycle.
  wire [LOW_W-1:0] low_read = low_flat[decoded_slot*LOW_W+:LOW_W];
  wire [HIGH_W-1:0] high_read = high_flat[decoded_slot*HIGH_W+:HIGH_W];
  wire [HIGH_W-1:0] snapshot;
  wire snapshot_hit;

  generate
    if (HAS_COUNTERS != 0) begin : g_snapshot
      reg snapshot_valid_q;
      reg [SLOT_W-1:0] snapshot_slot_q;
      reg [HIGH_W-1:0] snapshot_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          snapshot_valid_q <= 1'b0;
          snapshot_slot_q  <= {SLOT_W{1'b0}};
          snapshot_q       <= {HIGH_W{1'b0}};
        end else if (read_stage) begin
          snapshot_valid_q <= decoded_counter && !decoded_high;
          snapshot_slot_q  <= decoded_slot;
          snapshot_q       <= high_read;
        end
      end

      assign snapshot = snapshot_q;
      assign snapshot_hit = snapshot_valid_q && (snapshot_slot_q == decoded_slot);
    end else begin : g_no_snapshot
      assign snapshot = {HIGH_W{1'b0}};
      assign snapshot_hit = 1'b0;
    end
  endgenerate

  always @* begin
    prf_reg_rdata = {DATA_W{1'b0}};
    if (decoded_ctrl) begin
      prf_reg_rdata[CL2_PERF_CTRL_FREEZE] = freeze;
    end else if (decoded_counter && decoded_high) begin
      prf_reg_rdata[HIGH_W-1:0] = snapshot_hit ? snapshot : high_read;
    end else if (decoded_counter) begin
      prf_reg_rdata = low_read;
    end
  end

endmodule
