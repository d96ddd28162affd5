// Testbench for cl2_regs against a cycle-level register model.
module regs_tb;

  parameter int BANKS = 4;
  parameter int SETS = 512;
  parameter int HAS_PREFETCH = 1;
  parameter int HAS_ATOMICS = 1;
  parameter int HAS_IO = 1;
  parameter int HAS_ECC = 1;
  parameter int HAS_COUNTERS = 1;

  localparam int LA_W = 38;
  localparam int PORTS = 2;
  localparam int ERR_PORTS = 4;
  localparam int SOURCES = BANKS * ERR_PORTS;
  localparam int MASKS = 9;
  localparam int CORES = 8;
  localparam int EVENTS = 13;
  localparam int SET_W = $clog2(SETS);
  localparam int SEL_W = BANKS > 1 ? $clog2(BANKS) : 1;
  localparam int SLOTS = 76;
  localparam int INT_W = 7;
  localparam int MAX_REPORTS = 10;

  // Register map, typed in from the register table.
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] VERSION = 12'h004;
  localparam logic [11:0] BUILD = 12'h008;
  localparam logic [11:0] STATUS = 12'h00C;
  localparam logic [11:0] INT_STATUS = 12'h010;
  localparam logic [11:0] INT_ENABLE = 12'h014;
  localparam logic [11:0] PART_MASK_CORE0 = 12'h020;
  localparam logic [11:0] PART_MASK_IO = 12'h040;
  localparam logic [11:0] ERR_INFO = 12'h080;
  localparam logic [11:0] ERR_ADDR_LO = 12'h084;
  localparam logic [11:0] ERR_ADDR_HI = 12'h088;
  localparam logic [11:0] ERR_CLEAR = 12'h08C;
  localparam logic [11:0] CNT_BASE = 12'h090;  // four counters, 4 bytes apart
  localparam logic [11:0] ERR_OVERFLOW = 12'h0A0;
  localparam logic [11:0] SCRUB_INTERVAL = 12'h0C0;
  localparam logic [11:0] SCRUB_PASSES = 12'h0C4;
  localparam logic [11:0] MNT_CMD = 12'h100;
  localparam logic [11:0] MNT_STATUS = 12'h104;
  localparam logic [11:0] MNT_ADDR_LO = 12'h108;
  localparam logic [11:0] MNT_ADDR_HI = 12'h10C;
  localparam logic [11:0] MNT_ROW = 12'h110;
  localparam logic [11:0] FLUSH_CTRL = 12'h120;
  localparam logic [11:0] FLUSH_PROGRESS = 12'h124;
  localparam logic [11:0] PF_CTRL0 = 12'h200;
  localparam logic [11:0] PF_THRESHOLD = 12'h220;
  localparam logic [11:0] PERF_CTRL = 12'h400;
  localparam logic [11:0] PERF_CORE_REQ = 12'h480;
  localparam logic [11:0] PERF_AXI = 12'h4C0;
  localparam logic [11:0] PERF_BANK = 12'h600;

  // PLUSARGS
  int max_cycles;
  int operations;
  int event_pct;

  initial begin
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 600000;
    if (!$value$plusargs("ops=%d", operations)) operations = 4000;
    if (!$value$plusargs("events=%d", event_pct)) event_pct = 20;
  end

  // CLOCK AND WATCHDOG
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  bit passed = 1'b0;

  always #5ns clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $display("TEST FAILED: watchdog expired after %0d cycles", cycle);
      $fatal(1);
    end
  end

  function automatic void fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1);
  endfunction

  function automatic void mismatch(string what);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // DUT
  logic                    psel = 1'b0;
  logic                    penable = 1'b0;
  logic                    pwrite = 1'b0;
  logic [            11:0] paddr = '0;
  logic [            31:0] pwdata = '0;
  logic [             3:0] pstrb = '0;
  logic [             2:0] pprot = '0;
  logic [            31:0] prdata;
  logic                    pready;
  logic                    pslverr;
  logic                    irq;
  logic [    MASKS*16-1:0] part_mask;
  logic                    mask_write;
  logic                    init_done;
  logic [            23:0] scrub_interval;
  logic [       CORES-1:0] pf_enable;
  logic [     CORES*3-1:0] pf_degree;
  logic [     CORES*4-1:0] pf_distance;
  logic [             5:0] pf_threshold;
  logic [       BANKS-1:0] bank_init_done = '0;
  logic [     SOURCES-1:0] bank_err_valid = '0;
  logic [   SOURCES*3-1:0] bank_err_type = '0;
  logic [SOURCES*LA_W-1:0] bank_err_line = '0;
  logic [   SOURCES*8-1:0] bank_err_syndrome = '0;
  logic [       PORTS-1:0] axm_err_valid = '0;
  logic [  PORTS*LA_W-1:0] axm_err_line = '0;
  logic [     PORTS*2-1:0] axm_err_bank = '0;
  logic [       BANKS-1:0] bank_scrub_pass = '0;
  logic [BANKS*EVENTS-1:0] bank_perf_event = '0;
  logic [       CORES-1:0] adp_req_event = '0;
  logic [       PORTS-1:0] axm_ar_event = '0;
  logic [       PORTS-1:0] axm_aw_event = '0;
  logic [       BANKS-1:0] mnt_req_valid;
  logic [     BANKS*3-1:0] mnt_req_op;
  logic [  BANKS*LA_W-1:0] mnt_req_line;
  logic [ BANKS*SET_W-1:0] mnt_req_set;
  logic [     BANKS*4-1:0] mnt_req_way;
  // The banks never take an operation here, so a command stays busy until
  // reset. The maintenance bench covers the rest.
  logic [       BANKS-1:0] bank_mnt_take = '0;
  logic [       BANKS-1:0] bank_mnt_done = '0;
  logic [     BANKS*2-1:0] bank_mnt_status = '0;

  cl2_regs #(
      .BANKS       (BANKS),
      .SETS        (SETS),
      .HAS_PREFETCH(HAS_PREFETCH),
      .HAS_ATOMICS (HAS_ATOMICS),
      .HAS_IO      (HAS_IO),
      .HAS_ECC     (HAS_ECC),
      .HAS_COUNTERS(HAS_COUNTERS)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .apb_psel          (psel),
      .apb_penable       (penable),
      .apb_pwrite        (pwrite),
      .apb_paddr         (paddr),
      .apb_pwdata        (pwdata),
      .apb_pstrb         (pstrb),
      .apb_pprot         (pprot),
      .apb_prdata        (prdata),
      .apb_pready        (pready),
      .apb_pslverr       (pslverr),
      .irq               (irq),
      .ctl_part_mask     (part_mask),
      .ctl_mask_write    (mask_write),
      .ctl_init_done     (init_done),
      .ctl_scrub_interval(scrub_interval),
      .ctl_pf_enable     (pf_enable),
      .ctl_pf_degree     (pf_degree),
      .ctl_pf_distance   (pf_distance),
      .ctl_pf_threshold  (pf_threshold),
      .bank_init_done    (bank_init_done),
      .bank_err_valid    (bank_err_valid),
      .bank_err_type     (bank_err_type),
      .bank_err_line     (bank_err_line),
      .bank_err_syndrome (bank_err_syndrome),
      .axm_err_valid     (axm_err_valid),
      .axm_err_line      (axm_err_line),
      .axm_err_bank      (axm_err_bank),
      .bank_scrub_pass   (bank_scrub_pass),
      .bank_perf_event   (bank_perf_event),
      .adp_req_event     (adp_req_event),
      .axm_ar_event      (axm_ar_event),
      .axm_aw_event      (axm_aw_event),
      .mnt_req_valid     (mnt_req_valid),
      .mnt_req_op        (mnt_req_op),
      .mnt_req_line      (mnt_req_line),
      .mnt_req_set       (mnt_req_set),
      .mnt_req_way       (mnt_req_way),
      .bank_mnt_take     (bank_mnt_take),
      .bank_mnt_done     (bank_mnt_done),
      .bank_mnt_status   (bank_mnt_status),
      .mnt_fence_open    (),
      .mnt_fence_close   (),
      .mnt_fence_line    (),
      .mnt_fence_mask    (),
      .axm_fence_done    ('0),
      .axm_fence_err     ('0)
  );

  // REGISTER MODEL
  // Error events are registered at the block boundary, so an event pulsed in
  // cycle t changes the registers at the end of t+1. An APB write changes
  // them at the end of its access cycle, and read data is the value in the
  // setup cycle.
  logic [INT_W-1:0] m_int_status;
  logic [INT_W-1:0] m_int_enable;
  logic [15:0] m_mask[MASKS];
  logic [31:0] m_counter[4];
  logic [31:0] m_overflow;
  logic m_log_valid;
  logic [2:0] m_log_type;
  logic [7:0] m_log_syndrome;
  logic [1:0] m_log_bank;
  logic [LA_W-1:0] m_log_line;
  logic m_init_done;
  logic m_mask_write;
  logic m_irq;
  logic [23:0] m_scrub_interval;
  logic [31:0] m_scrub_passes;
  logic [CORES-1:0] m_pf_enable;
  logic [2:0] m_pf_degree[CORES];
  logic [3:0] m_pf_distance[CORES];
  logic [5:0] m_pf_threshold;
  logic [LA_W-1:0] m_mnt_line;
  logic [3:0] m_mnt_way;
  logic [SET_W-1:0] m_mnt_set;
  logic [SEL_W-1:0] m_mnt_bank;
  bit m_op_busy;
  bit m_flush_busy;
  bit m_freeze;
  logic [31:0] m_perf_low[SLOTS];
  logic [15:0] m_perf_high[SLOTS];
  bit m_snapshot_valid;
  int m_snapshot_slot;
  logic [15:0] m_snapshot;

  // PSLVERR of the transfer in its access phase, decided at its setup
  bit access_refused = 1'b0;

  typedef struct {
    logic [SOURCES-1:0]      bank_valid;
    logic [SOURCES*3-1:0]    bank_type;
    logic [SOURCES*LA_W-1:0] bank_line;
    logic [SOURCES*8-1:0]    bank_syndrome;
    logic [PORTS-1:0]        axm_valid;
    logic [PORTS*LA_W-1:0]   axm_line;
    logic [PORTS*2-1:0]      axm_bank;
    logic [BANKS-1:0]        scrub_pass;
  } events_t;
  events_t pending;

  int logged = 0;
  int counted = 0;
  int overflowed = 0;
  int passes_counted = 0;

  function automatic logic [31:0] expected_build();
    logic [31:0] value = '0;
    value[2:0] = 3'(BANKS);
    value[7:4] = 4'($clog2(SETS));
    value[8]   = (HAS_PREFETCH != 0);
    value[9]   = (HAS_ATOMICS != 0);
    value[10]  = (HAS_IO != 0);
    value[11]  = (HAS_ECC != 0);
    value[12]  = (HAS_COUNTERS != 0);
    return value;
  endfunction

  // Bits 1:0 of the address are ignored.
  function automatic logic [11:0] word(logic [11:0] addr);
    return {addr[11:2], 2'b00};
  endfunction

  // Counter slot of a performance counter address, -1 if it is none.
  function automatic int perf_slot(logic [11:0] addr);
    if (addr >= PERF_CORE_REQ && addr < PERF_CORE_REQ + 8 * CORES)
      return 64 + (addr - PERF_CORE_REQ) / 8;
    if (addr >= PERF_AXI && addr < PERF_AXI + 32) return 72 + (addr - PERF_AXI) / 8;
    if (addr >= PERF_BANK && addr < PERF_BANK + 4 * 128) begin
      int bank = (addr - PERF_BANK) / 128;
      int kind = ((addr - PERF_BANK) % 128) / 8;
      if (kind < EVENTS) return bank * 16 + kind;
    end
    return -1;
  endfunction

  function automatic bit slot_built(int slot);
    int kind = slot % 16;
    if (HAS_COUNTERS == 0) return 1'b0;
    if (slot >= 64) return 1'b1;
    if (slot / 16 >= BANKS) return 1'b0;
    if (HAS_ECC == 0 && (kind == 11 || kind == 12)) return 1'b0;
    if (HAS_PREFETCH == 0 && (kind == 9 || kind == 10)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit mapped(logic [11:0] byte_addr);
    logic [11:0] addr = word(byte_addr);
    if (addr <= INT_ENABLE) return 1'b1;
    if (addr >= PART_MASK_CORE0 && addr <= PART_MASK_IO) return 1'b1;
    if (addr >= ERR_INFO && addr <= ERR_OVERFLOW) return 1'b1;
    if (addr == SCRUB_INTERVAL || addr == SCRUB_PASSES) return 1'b1;
    if (addr >= MNT_CMD && addr <= MNT_ROW) return 1'b1;
    if (addr == FLUSH_CTRL || addr == FLUSH_PROGRESS) return 1'b1;
    if (addr >= PF_CTRL0 && addr <= PF_THRESHOLD) return 1'b1;
    if (addr == PERF_CTRL || perf_slot(addr) >= 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit read_only(logic [11:0] byte_addr);
    logic [11:0] addr = word(byte_addr);
    return addr == ID || addr == VERSION || addr == BUILD || addr == STATUS || addr == ERR_INFO
        || addr == ERR_ADDR_LO || addr == ERR_ADDR_HI || addr == MNT_STATUS
        || addr == FLUSH_PROGRESS;
  endfunction

  function automatic bit mnt_busy();
    return !m_init_done || m_op_busy || m_flush_busy;
  endfunction

  // A command is refused while the sequencer is busy, and an unknown one
  // always.
  function automatic bit refused(logic [11:0] byte_addr, bit write, logic [31:0] data);
    logic [11:0] addr = word(byte_addr);
    if (!write) return 1'b0;
    if (addr == MNT_CMD) return mnt_busy() || data[2:0] > 3'd3;
    if (addr == FLUSH_CTRL) return data[0] && mnt_busy();
    return 1'b0;
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] byte_addr);
    logic [11:0] addr = word(byte_addr);
    logic [31:0] value = '0;
    int slot = perf_slot(addr);
    if (!mapped(addr)) return '0;
    if (HAS_ECC == 0 && (addr == SCRUB_INTERVAL || addr == SCRUB_PASSES)) return '0;
    if (HAS_PREFETCH == 0 && addr >= PF_CTRL0 && addr <= PF_THRESHOLD) return '0;
    if (HAS_COUNTERS == 0 && (addr == PERF_CTRL || slot >= 0)) return '0;
    case (addr)
      ID: value = 32'h434C_3200;
      VERSION: value = 32'h0001_0000;
      BUILD: value = expected_build();
      STATUS: value[0] = m_init_done;
      INT_STATUS: value[INT_W-1:0] = m_int_status;
      INT_ENABLE: value[INT_W-1:0] = m_int_enable;
      ERR_INFO: begin
        value[0] = m_log_valid;
        value[3:1] = m_log_type;
        value[15:8] = m_log_syndrome;
        value[17:16] = m_log_bank;
      end
      ERR_ADDR_LO: value = {m_log_line[25:0], 6'd0};
      ERR_ADDR_HI: value[11:0] = m_log_line[37:26];
      ERR_CLEAR: value = '0;
      ERR_OVERFLOW: value = m_overflow;
      SCRUB_INTERVAL: value[23:0] = m_scrub_interval;
      SCRUB_PASSES: value = m_scrub_passes;
      MNT_CMD, FLUSH_CTRL, FLUSH_PROGRESS: value = '0;
      MNT_STATUS: begin
        value[0] = mnt_busy();
        value[1] = m_flush_busy;
      end
      MNT_ADDR_LO: value = {m_mnt_line[25:0], 6'd0};
      MNT_ADDR_HI: value[11:0] = m_mnt_line[37:26];
      MNT_ROW: begin
        value[3:0] = m_mnt_way;
        value[4+:SET_W] = m_mnt_set;
        value[24+:SEL_W] = m_mnt_bank;
      end
      PF_THRESHOLD: value[5:0] = m_pf_threshold;
      PERF_CTRL: value[0] = m_freeze;
      default: begin
        if (addr >= PART_MASK_CORE0 && addr <= PART_MASK_IO) begin
          value[15:0] = m_mask[(addr-PART_MASK_CORE0)/4];
        end else if (addr >= PF_CTRL0 && addr < PF_THRESHOLD) begin
          int core = (addr - PF_CTRL0) / 4;
          value[0] = m_pf_enable[core];
          value[6:4] = m_pf_degree[core];
          value[11:8] = m_pf_distance[core];
        end else if (slot >= 0) begin
          if (addr[2] == 1'b0) value = m_perf_low[slot];
          else if (m_snapshot_valid && m_snapshot_slot == slot) value[15:0] = m_snapshot;
          else value[15:0] = m_perf_high[slot];
        end else begin
          value = m_counter[(addr-CNT_BASE)/4];
        end
      end
    endcase
    return value;
  endfunction

  // A read of a counter's low half keeps its high half for the read that
  // follows.
  function automatic void model_read_done(logic [11:0] byte_addr);
    logic [11:0] addr = word(byte_addr);
    int slot = perf_slot(addr);
    m_snapshot_valid = HAS_COUNTERS != 0 && slot >= 0 && addr[2] == 1'b0;
    if (m_snapshot_valid) begin
      m_snapshot_slot = slot;
      m_snapshot = m_perf_high[slot];
    end
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strobe);
    logic [31:0] value = old;
    for (int lane = 0; lane < 4; lane++) if (strobe[lane]) value[lane*8+:8] = data[lane*8+:8];
    return value;
  endfunction

  function automatic int counter_of(logic [2:0] kind);
    case (kind)
      3'd1: return 0;
      3'd2: return 1;
      3'd3, 3'd4: return 2;
      3'd5: return 3;
      default: return -1;
    endcase
  endfunction

  function automatic logic [31:0] saturate(logic [31:0] value, int add);
    longint sum = longint'(value) + add;
    return (sum > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(sum);
  endfunction

  task automatic model_reset();
    m_int_status = '0;
    m_int_enable = '0;
    foreach (m_mask[index]) m_mask[index] = '0;
    foreach (m_counter[index]) m_counter[index] = '0;
    m_overflow = '0;
    m_log_valid = 1'b0;
    m_log_type = '0;
    m_log_syndrome = '0;
    m_log_bank = '0;
    m_log_line = '0;
    m_init_done = 1'b0;
    m_mask_write = 1'b0;
    m_irq = 1'b0;
    m_scrub_interval = '0;
    m_scrub_passes = '0;
    m_pf_enable = '0;
    foreach (m_pf_degree[core]) m_pf_degree[core] = 3'd1;
    foreach (m_pf_distance[core]) m_pf_distance[core] = 4'd1;
    m_pf_threshold = 6'd24;
    m_mnt_line = '0;
    m_mnt_way = '0;
    m_mnt_set = '0;
    m_mnt_bank = '0;
    m_op_busy = 1'b0;
    m_flush_busy = 1'b0;
    m_freeze = 1'b0;
    foreach (m_perf_low[slot]) m_perf_low[slot] = '0;
    foreach (m_perf_high[slot]) m_perf_high[slot] = '0;
    m_snapshot_valid = 1'b0;
    m_snapshot_slot = 0;
    m_snapshot = '0;
    pending = '{default: '0};
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) model_reset();
    else model_step();
  end

  task automatic model_step();
    logic [11:0] addr = word(paddr);
    bit write = psel && penable && pready && pwrite && !access_refused;
    logic [31:0] bits = pwdata & {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
    logic [INT_W-1:0] set = '0;
    int add[4] = '{0, 0, 0, 0};
    int total = 0;
    int passes = 0;
    bit clear_log = write && addr == ERR_CLEAR && bits[0];
    bit found = 1'b0;
    int slot = perf_slot(addr);

    m_irq = |(m_int_status & m_int_enable);

    // Events of the cycle before
    for (int source = 0; source < SOURCES; source++) begin
      logic [2:0] kind = pending.bank_type[source*3+:3];
      if (pending.bank_valid[source] && counter_of(kind) >= 0) begin
        set[kind-1] = 1'b1;
        add[counter_of(kind)]++;
        total++;
      end
    end
    for (int port = 0; port < PORTS; port++) begin
      if (pending.axm_valid[port]) begin
        set[3] = 1'b1;
        add[2]++;
        total++;
      end
    end
    for (int bank = 0; bank < BANKS; bank++) passes += pending.scrub_pass[bank];

    // Log the lowest bank, then the lower type, then the lower port with a
    // bank port ahead of an AXI master
    if (!m_log_valid || clear_log) begin
      for (int bank = 0; bank < BANKS && !found; bank++) begin
        for (int port = 0; port < ERR_PORTS; port++) begin
          int source = bank * ERR_PORTS + port;
          logic [2:0] kind = pending.bank_type[source*3+:3];
          if (pending.bank_valid[source] && counter_of(
                  kind
              ) >= 0 && (!found || kind < m_log_type)) begin
            found = 1'b1;
            m_log_type = kind;
            m_log_syndrome = pending.bank_syndrome[source*8+:8];
            m_log_line = pending.bank_line[source*LA_W+:LA_W];
            m_log_bank = 2'(bank);
          end
        end
        for (int port = 0; port < PORTS; port++) begin
          if (pending.axm_valid[port] && pending.axm_bank[port*2+:2] == bank
              && (!found || m_log_type > 3'd4)) begin
            found = 1'b1;
            m_log_type = 3'd4;
            m_log_syndrome = '0;
            m_log_line = pending.axm_line[port*LA_W+:LA_W];
            m_log_bank = 2'(bank);
          end
        end
      end
    end
    if (found) begin
      m_log_valid = 1'b1;
      logged++;
    end else if (clear_log) begin
      m_log_valid = 1'b0;
    end

    // Interrupts, a new event wins over the clear
    if (write && addr == INT_STATUS) m_int_status = (m_int_status & ~bits[INT_W-1:0]) | set;
    else m_int_status = m_int_status | set;
    if (write && addr == INT_ENABLE)
      m_int_enable = INT_W'(merge({25'd0, m_int_enable}, pwdata, pstrb));

    // Counters, a write wins over the events of that cycle
    for (int index = 0; index < 4; index++) begin
      if (write && addr == CNT_BASE + 12'(4 * index)) begin
        m_counter[index] = merge(m_counter[index], pwdata, pstrb);
      end else begin
        m_counter[index] = saturate(m_counter[index], add[index]);
        counted += add[index];
      end
    end
    if (write && addr == ERR_OVERFLOW) begin
      m_overflow = merge(m_overflow, pwdata, pstrb);
    end else begin
      m_overflow = saturate(m_overflow, total - int'(found));
      overflowed += total - int'(found);
    end

    // Masks
    m_mask_write = 1'b0;
    if (write && addr >= PART_MASK_CORE0 && addr <= PART_MASK_IO) begin
      int index = (addr - PART_MASK_CORE0) / 4;
      m_mask[index] = merge({16'd0, m_mask[index]}, pwdata, pstrb);
      m_mask_write  = 1'b1;
    end

    // Scrubber
    if (HAS_ECC != 0) begin
      if (write && addr == SCRUB_INTERVAL)
        m_scrub_interval = 24'(merge({8'd0, m_scrub_interval}, pwdata, pstrb));
      if (write && addr == SCRUB_PASSES) begin
        m_scrub_passes = merge(m_scrub_passes, pwdata, pstrb);
      end else begin
        m_scrub_passes = saturate(m_scrub_passes, passes);
        passes_counted += passes;
      end
    end

    // Prefetcher, a zero degree or distance is kept as 1
    if (HAS_PREFETCH != 0 && write && addr >= PF_CTRL0 && addr < PF_THRESHOLD) begin
      int core = (addr - PF_CTRL0) / 4;
      logic [31:0] value = merge(
          {
            20'd0, m_pf_distance[core], 1'b0, m_pf_degree[core], 3'd0, m_pf_enable[core]
          },
          pwdata,
          pstrb
      );
      m_pf_enable[core]   = value[0];
      m_pf_degree[core]   = value[6:4] == 0 ? 3'd1 : value[6:4];
      m_pf_distance[core] = value[11:8] == 0 ? 4'd1 : value[11:8];
    end
    if (HAS_PREFETCH != 0 && write && addr == PF_THRESHOLD) begin
      logic [31:0] value = merge({26'd0, m_pf_threshold}, pwdata, pstrb);
      m_pf_threshold = value[5:0] > 6'd32 ? 6'd32 : value[5:0];
    end

    // Maintenance
    if (write && addr == MNT_ADDR_LO) begin
      logic [31:0] value = merge({m_mnt_line[25:0], 6'd0}, pwdata, pstrb);
      m_mnt_line[25:0] = value[31:6];
    end
    if (write && addr == MNT_ADDR_HI) begin
      logic [31:0] value = merge({20'd0, m_mnt_line[37:26]}, pwdata, pstrb);
      m_mnt_line[37:26] = value[11:0];
    end
    if (write && addr == MNT_ROW) begin
      logic [31:0] old = '0;
      logic [31:0] value;
      old[3:0] = m_mnt_way;
      old[4+:SET_W] = m_mnt_set;
      old[24+:SEL_W] = m_mnt_bank;
      value = merge(old, pwdata, pstrb);
      m_mnt_way = value[3:0];
      m_mnt_set = value[4+:SET_W];
      m_mnt_bank = value[24+:SEL_W] & SEL_W'(BANKS - 1);
    end
    if (write && addr == MNT_CMD) m_op_busy = 1'b1;
    if (write && addr == FLUSH_CTRL && pwdata[0]) m_flush_busy = 1'b1;

    // Performance counters
    if (HAS_COUNTERS != 0 && write && addr == PERF_CTRL) begin
      if (pstrb[0]) m_freeze = pwdata[0];
      if (bits[1]) begin
        foreach (m_perf_low[index]) m_perf_low[index] = '0;
        foreach (m_perf_high[index]) m_perf_high[index] = '0;
      end
    end
    if (write && slot >= 0 && slot_built(slot)) begin
      if (addr[2] == 1'b0) m_perf_low[slot] = merge(m_perf_low[slot], pwdata, pstrb);
      else m_perf_high[slot] = 16'(merge({16'd0, m_perf_high[slot]}, pwdata, pstrb));
    end

    m_init_done = &bank_init_done;

    pending.bank_valid = bank_err_valid;
    pending.bank_type = bank_err_type;
    pending.bank_line = bank_err_line;
    pending.bank_syndrome = bank_err_syndrome;
    pending.axm_valid = axm_err_valid;
    pending.axm_line = axm_err_line;
    pending.axm_bank = axm_err_bank;
    pending.scrub_pass = bank_scrub_pass;
  endtask

  // OUTPUT CHECKS
  always @(negedge clk) begin
    if (!rst_n && (pready !== 1'b0 || pslverr !== 1'b0 || irq !== 1'b0))
      mismatch("PREADY, PSLVERR or irq high in reset");
    if (rst_n) begin
      logic [MASKS*16-1:0] masks;
      logic [ CORES*3-1:0] degrees;
      logic [ CORES*4-1:0] distances;
      for (int index = 0; index < MASKS; index++) masks[index*16+:16] = m_mask[index];
      for (int core = 0; core < CORES; core++) begin
        degrees[core*3+:3]   = HAS_PREFETCH != 0 ? m_pf_degree[core] : 3'd0;
        distances[core*4+:4] = HAS_PREFETCH != 0 ? m_pf_distance[core] : 4'd0;
      end
      if (irq !== m_irq) mismatch($sformatf("irq %0d, model %0d", irq, m_irq));
      if (part_mask !== masks) mismatch("ctl_part_mask differs from the model");
      if (mask_write !== m_mask_write) mismatch("ctl_mask_write differs from the model");
      if (init_done !== m_init_done) mismatch("ctl_init_done differs from the model");
      if (!(psel && penable) && pready !== 1'b0) mismatch("PREADY high outside an access phase");
      if (scrub_interval !== (HAS_ECC != 0 ? m_scrub_interval : 24'd0))
        mismatch("ctl_scrub_interval differs from the model");
      if (pf_enable !== (HAS_PREFETCH != 0 ? m_pf_enable : 8'd0))
        mismatch("ctl_pf_enable differs from the model");
      if (pf_degree !== degrees) mismatch("ctl_pf_degree differs from the model");
      if (pf_distance !== distances) mismatch("ctl_pf_distance differs from the model");
      if (pf_threshold !== (HAS_PREFETCH != 0 ? m_pf_threshold : 6'd0))
        mismatch("ctl_pf_threshold differs from the model");
      if ((|mnt_req_valid) !== (m_op_busy || m_flush_busy))
        mismatch("maintenance offer does not match the commands accepted");
    end
  end

  // APB MASTER
  int reads = 0;
  int writes = 0;
  int slave_errors = 0;

  task automatic apb_access(logic [11:0] addr, bit write, logic [31:0] data, logic [3:0] strobe);
    logic [31:0] expect_data;
    bit expect_error;
    int waits = 0;
    // Called at a falling edge. The setup phase starts here, so calls made
    // back to back give back-to-back transfers.
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strobe : 4'd0;
    pprot = 3'($urandom_range(7, 0));
    expect_data = write ? 32'd0 : model_read(addr);
    expect_error = !mapped(addr) || (write && read_only(addr)) || refused(addr, write, data);
    if (!write) model_read_done(addr);
    @(negedge clk);
    penable = 1'b1;
    access_refused = expect_error;
    #1;
    // Offsets 0x400 to 0x7FF answer after one wait state, all others at once.
    while (pready !== 1'b1 && waits < 4) begin
      @(negedge clk);
      #1;
      waits++;
    end
    if (waits != (addr[11:10] == 2'b01 ? 1 : 0))
      mismatch($sformatf("%0d wait states at %h", waits, addr));
    if (pslverr !== expect_error)
      mismatch(
          $sformatf(
          "%s %h: PSLVERR %0d, expected %0d", write ? "write" : "read", addr, pslverr, expect_error
          ));
    if (!write && !expect_error && prdata !== expect_data)
      mismatch($sformatf("read %h: %h, expected %h", addr, prdata, expect_data));
    if (expect_error) slave_errors++;
    if (write) writes++;
    else reads++;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    access_refused = 1'b0;
  endtask

  task automatic apb_read(logic [11:0] addr);
    apb_access(addr, 1'b0, 32'd0, 4'd0);
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe = 4'hF);
    apb_access(addr, 1'b1, data, strobe);
  endtask

  // EVENT SOURCES
  bit events_on = 1'b0;
  int event_kinds_seen[8];

  // Directed events are pulsed for the cycle after the falling edge where
  // they are set.
  logic [SOURCES-1:0] directed_bank = '0;
  logic [2:0] directed_type[SOURCES];
  logic [PORTS-1:0] directed_axm = '0;
  logic [1:0] directed_axm_bank[PORTS];

  always @(negedge clk) begin
    bank_err_valid  <= '0;
    axm_err_valid   <= '0;
    bank_scrub_pass <= '0;
    if (rst_n && !events_on) begin
      for (int source = 0; source < SOURCES; source++) begin
        if (directed_bank[source]) begin
          bank_err_valid[source] <= 1'b1;
          bank_err_type[source*3+:3] <= directed_type[source];
          bank_err_line[source*LA_W+:LA_W] <= {$urandom(), $urandom()};
          bank_err_syndrome[source*8+:8] <= 8'($urandom());
        end
      end
      for (int port = 0; port < PORTS; port++) begin
        if (directed_axm[port]) begin
          axm_err_valid[port] <= 1'b1;
          axm_err_line[port*LA_W+:LA_W] <= {$urandom(), $urandom()};
          axm_err_bank[port*2+:2] <= directed_axm_bank[port];
        end
      end
      directed_bank = '0;
      directed_axm  = '0;
    end
    if (rst_n && events_on) begin
      for (int source = 0; source < SOURCES; source++) begin
        if (chance(event_pct / 2)) begin
          logic [2:0] kind;
          kind = chance(90) ? 3'($urandom_range(5, 1)) : 3'($urandom_range(7, 6));
          if (chance(3)) kind = 3'd0;
          bank_err_valid[source] <= 1'b1;
          bank_err_type[source*3+:3] <= kind;
          bank_err_line[source*LA_W+:LA_W] <= {$urandom(), $urandom()};
          bank_err_syndrome[source*8+:8] <= 8'($urandom());
          event_kinds_seen[kind]++;
        end
      end
      for (int port = 0; port < PORTS; port++) begin
        if (chance(event_pct / 2)) begin
          axm_err_valid[port] <= 1'b1;
          axm_err_line[port*LA_W+:LA_W] <= {$urandom(), $urandom()};
          axm_err_bank[port*2+:2] <= 2'($urandom_range(BANKS - 1, 0));
        end
      end
      for (int bank = 0; bank < BANKS; bank++) bank_scrub_pass[bank] <= chance(event_pct / 2);
    end
  end

  // TEST SEQUENCE
  logic [11:0] targets[$];

  task automatic random_operation();
    logic [11:0] addr;
    int pick = $urandom_range(99, 0);
    if (pick < 5) addr = 12'($urandom_range(4095, 0));
    else addr = targets[$urandom_range(targets.size()-1, 0)];
    if (chance(45)) begin
      logic [31:0] data = $urandom();
      logic [ 3:0] strobe = chance(70) ? 4'hF : 4'($urandom());
      // Counters are mostly set near the top so saturation is reached.
      if (((addr >= CNT_BASE && addr <= ERR_OVERFLOW) || addr == SCRUB_PASSES) && chance(50))
        data = 32'hFFFF_FFF0 | 32'($urandom_range(15, 0));
      if (addr == ERR_CLEAR && chance(70)) data[0] = 1'b1;
      // Maintenance commands are rare, since the first one stays busy.
      if ((addr == MNT_CMD || addr == FLUSH_CTRL) && chance(80)) addr = MNT_ADDR_LO;
      if (addr == PERF_CTRL && chance(70)) data[1] = 1'b0;
      apb_write(addr, data, strobe);
    end else begin
      apb_read(addr);
    end
    if (chance(20)) repeat ($urandom_range(3, 1)) @(negedge clk);
  endtask

  // One cycle of chosen events, optionally with an APB write whose access
  // phase meets them in the register stage. Sources are bank * ERR_PORTS +
  // port.
  task automatic directed_case(int source_a, logic [2:0] type_a, int source_b, logic [2:0] type_b,
                               int axm_bank, logic [11:0] write_addr, logic [31:0] write_data);
    apb_write(ERR_CLEAR, 32'd1);
    apb_write(INT_STATUS, 32'h7F);
    if (source_a >= 0 && source_a < SOURCES) begin
      directed_bank[source_a] = 1'b1;
      directed_type[source_a] = type_a;
    end
    if (source_b >= 0 && source_b < SOURCES) begin
      directed_bank[source_b] = 1'b1;
      directed_type[source_b] = type_b;
    end
    if (axm_bank >= 0 && axm_bank < BANKS) begin
      directed_axm[axm_bank%PORTS] = 1'b1;
      directed_axm_bank[axm_bank%PORTS] = 2'(axm_bank);
    end
    // The events are pulsed in the setup cycle of this write, so they reach
    // the registers at the end of its access cycle.
    if (write_addr != 12'hFFF) apb_write(write_addr, write_data);
    else repeat (2) @(negedge clk);
    check_all_reads();
  endtask

  task automatic directed_cases();
    int last = (BANKS - 1) * ERR_PORTS;
    directed_case(2, 3'd5, -1, 3'd0, 0, 12'hFFF, 0);  // protocol against writeback, same bank
    directed_case(last + 1, 3'd3, -1, 3'd0, BANKS - 1, 12'hFFF, 0);  // fill bus against writeback
    directed_case(last, 3'd1, last - 1, 3'd5, -1, 12'hFFF, 0);  // lowest bank first
    directed_case(0, 3'd2, 2, 3'd5, -1, 12'hFFF, 0);  // two ports of one bank
    directed_case(2, 3'd1, 0, 3'd1, -1, 12'hFFF, 0);  // same type, lower port
    directed_case(3, 3'd2, 0, 3'd2, -1, 12'hFFF, 0);  // data array ahead of victim RAM
    directed_case(0, 3'd4, -1, 3'd0, 0, 12'hFFF, 0);  // bank port ahead of its AXI master
    directed_case(0, 3'd2, -1, 3'd0, -1, ERR_CLEAR, 32'd1);  // clear and a new error
    directed_case(0, 3'd1, -1, 3'd0, -1, INT_STATUS, 32'h1);  // clear and a set of one bit
    directed_case(0, 3'd1, -1, 3'd0, -1, CNT_BASE, 32'h55);  // counter write and an event
    directed_case(-1, 3'd0, -1, 3'd0, BANKS - 1, CNT_BASE + 8, 32'hFFFF_FFFF);
    directed_case(0, 3'd1, last, 3'd3, 0, ERR_OVERFLOW, 32'h10);  // overflow write and events
  endtask

  task automatic check_all_reads();
    foreach (targets[index]) apb_read(targets[index]);
  endtask

  // Each optional unit reads zero in a build without it, whatever is
  // written, and never answers PSLVERR.
  task automatic check_left_out();
    logic [11:0] scrub[$] = '{SCRUB_INTERVAL, SCRUB_PASSES};
    logic [11:0] prefetch[$] = '{PF_THRESHOLD};
    logic [11:0] counters[$] = '{PERF_CTRL, PERF_CORE_REQ, PERF_AXI + 12, PERF_BANK + 12'h188};
    for (int core = 0; core < CORES; core++) prefetch.push_back(PF_CTRL0 + 12'(4 * core));
    if (HAS_ECC == 0) foreach (scrub[index]) check_zero(scrub[index]);
    if (HAS_PREFETCH == 0) foreach (prefetch[index]) check_zero(prefetch[index]);
    if (HAS_COUNTERS == 0) foreach (counters[index]) check_zero(counters[index]);
    for (int bank = BANKS; bank < 4; bank++) check_zero(PERF_BANK + 12'(128 * bank));
  endtask

  task automatic check_zero(logic [11:0] addr);
    apb_write(addr, 32'hFFFF_FFFF);
    apb_read(addr);
    if (model_read(addr) != 0) mismatch($sformatf("model of %h is not zero", addr));
  endtask

  initial begin
    targets = '{
        ID,
        VERSION,
        BUILD,
        STATUS,
        INT_STATUS,
        INT_ENABLE,
        PART_MASK_IO,
        ERR_INFO,
        ERR_ADDR_LO,
        ERR_ADDR_HI,
        ERR_CLEAR,
        CNT_BASE,
        CNT_BASE + 4,
        CNT_BASE + 8,
        CNT_BASE + 12,
        ERR_OVERFLOW,
        SCRUB_INTERVAL,
        SCRUB_PASSES,
        MNT_CMD,
        MNT_STATUS,
        MNT_ADDR_LO,
        MNT_ADDR_HI,
        MNT_ROW,
        FLUSH_CTRL,
        FLUSH_PROGRESS,
        PF_THRESHOLD,
        PERF_CTRL
    };
    for (int core = 0; core < 8; core++) begin
      targets.push_back(PART_MASK_CORE0 + 12'(4 * core));
      targets.push_back(PF_CTRL0 + 12'(4 * core));
      targets.push_back(PERF_CORE_REQ + 12'(8 * core));
      targets.push_back(PERF_CORE_REQ + 12'(8 * core + 4));
    end
    for (int index = 0; index < 8; index++) targets.push_back(PERF_AXI + 12'(4 * index));
    for (int bank = 0; bank < 4; bank++) begin
      targets.push_back(PERF_BANK + 12'(128 * bank + 8 * $urandom_range(12, 0)));
      targets.push_back(PERF_BANK + 12'(128 * bank + 8 * $urandom_range(12, 0) + 4));
      targets.push_back(PERF_BANK + 12'(128 * bank + 8 * 11));
      targets.push_back(PERF_BANK + 12'(128 * bank + 8 * 9 + 4));
    end

    // APB is used in the first cycle after reset.
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    apb_read(ID);
    check_all_reads();

    // Every address: mapped ones answer, the rest give PSLVERR. Commands
    // are refused before initialization.
    for (int addr = 0; addr < 4096; addr++) apb_read(12'(addr));
    for (int addr = 0; addr < 2048; addr += 4) apb_write(12'(addr), $urandom(), 4'hF);
    check_all_reads();
    check_left_out();

    // Initialization done only when every bank is.
    for (int bank = 0; bank < BANKS; bank++) begin
      apb_read(STATUS);
      apb_read(MNT_STATUS);
      bank_init_done[bank] = 1'b1;
      repeat (2) @(negedge clk);
    end
    apb_read(STATUS);
    apb_read(MNT_STATUS);

    // Same-cycle meetings of events and writes.
    apb_write(INT_ENABLE, 32'h7F);
    directed_cases();

    // Random traffic with events, then with a reset in its middle.
    events_on = 1'b1;
    for (int op = 0; op < operations; op++) random_operation();
    check_all_reads();

    #2 rst_n = 1'b0;
    bank_init_done = '0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    apb_read(INT_STATUS);
    check_all_reads();
    bank_init_done = '1;
    for (int op = 0; op < operations / 2; op++) random_operation();
    events_on = 1'b0;
    repeat (4) @(negedge clk);
    check_all_reads();
    apb_write(INT_STATUS, 32'h7F);
    @(negedge clk);
    if (irq !== 1'b0) mismatch("irq still high after INT_STATUS cleared");

    $display("reads %0d, writes %0d, PSLVERR %0d, events logged %0d, counted %0d, overflow %0d",
             reads, writes, slave_errors, logged, counted, overflowed);
    if (logged < 20 || counted < 1000 || overflowed < 500)
      mismatch("too few events reached the model");
    if (HAS_ECC != 0 && passes_counted < 100) mismatch("too few scrub passes reached the model");
    if (errors > 0) fail($sformatf("%0d mismatches", errors));
    passed = 1'b1;
    $finish;
  end

  // Printed after the simulator's $finish message, so that it is the last
  // line of the log.
  final if (passed) $display("TEST PASSED");

endmodule
