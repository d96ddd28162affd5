// Testbench for the maintenance sequencer behind cl2_regs, with bank stubs.
module maint_tb;

  parameter int BANKS = 4;
  parameter int SETS = 16;
  parameter int HAS_PREFETCH = 1;
  parameter int HAS_ATOMICS = 1;
  parameter int HAS_IO = 1;
  parameter int HAS_ECC = 1;
  parameter int HAS_COUNTERS = 1;

  localparam int LA_W = 38;
  localparam int PORTS = 2;
  localparam int SOURCES = BANKS * 4;
  localparam int CORES = 8;
  localparam int EVENTS = 13;
  localparam int WAYS = 16;
  localparam int SET_W = $clog2(SETS);
  localparam int SEL_W = BANKS > 1 ? $clog2(BANKS) : 1;
  localparam int ROWS = SETS * WAYS;
  localparam int INT_W = 7;
  localparam int INT_MNT_DONE = 5;
  localparam int INT_FLUSH_DONE = 6;
  localparam int MAX_REPORTS = 10;

  // Register map, typed in from the register table.
  localparam logic [11:0] STATUS = 12'h00C;
  localparam logic [11:0] INT_STATUS = 12'h010;
  localparam logic [11:0] INT_ENABLE = 12'h014;
  localparam logic [11:0] MNT_CMD = 12'h100;
  localparam logic [11:0] MNT_STATUS = 12'h104;
  localparam logic [11:0] MNT_ADDR_LO = 12'h108;
  localparam logic [11:0] MNT_ADDR_HI = 12'h10C;
  localparam logic [11:0] MNT_ROW = 12'h110;
  localparam logic [11:0] FLUSH_CTRL = 12'h120;
  localparam logic [11:0] FLUSH_PROGRESS = 12'h124;

  // Maintenance operations
  localparam logic [2:0] CLEAN_ADDR = 3'd0;
  localparam logic [2:0] CLEAN_INV_ADDR = 3'd1;
  localparam logic [2:0] CLEAN_WAY = 3'd2;
  localparam logic [2:0] CLEAN_INV_WAY = 3'd3;

  // PLUSARGS
  int max_cycles;
  int operations;
  int take_pct;
  int max_latency;
  int error_pct;
  int flushes;

  initial begin
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 2000000;
    if (!$value$plusargs("ops=%d", operations)) operations = 300;
    if (!$value$plusargs("take=%d", take_pct)) take_pct = 60;
    if (!$value$plusargs("latency=%d", max_latency)) max_latency = 30;
    if (!$value$plusargs("errors=%d", error_pct)) error_pct = 5;
    if (!$value$plusargs("flushes=%d", flushes)) flushes = 3;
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
  logic                   psel = 1'b0;
  logic                   penable = 1'b0;
  logic                   pwrite = 1'b0;
  logic [           11:0] paddr = '0;
  logic [           31:0] pwdata = '0;
  logic [            3:0] pstrb = '0;
  logic [           31:0] prdata;
  logic                   pready;
  logic                   pslverr;
  logic                   irq;
  logic [          143:0] part_mask;
  logic                   mask_write;
  logic                   init_done;
  logic [           23:0] scrub_interval;
  logic [      CORES-1:0] pf_enable;
  logic [    CORES*3-1:0] pf_degree;
  logic [    CORES*4-1:0] pf_distance;
  logic [            5:0] pf_threshold;
  logic [      BANKS-1:0] bank_init_done = '0;
  logic [      BANKS-1:0] mnt_req_valid;
  logic [    BANKS*3-1:0] mnt_req_op;
  logic [ BANKS*LA_W-1:0] mnt_req_line;
  logic [BANKS*SET_W-1:0] mnt_req_set;
  logic [    BANKS*4-1:0] mnt_req_way;
  logic [      BANKS-1:0] bank_mnt_take = '0;
  logic [      BANKS-1:0] bank_mnt_done = '0;
  logic [    BANKS*2-1:0] bank_mnt_status = '0;
  logic [      BANKS-1:0] fence_open;
  logic [      BANKS-1:0] fence_close;
  logic [       LA_W-1:0] fence_line;
  logic [       LA_W-1:0] fence_mask;
  logic [      BANKS-1:0] fence_done = '0;
  logic [      BANKS-1:0] fence_err = '0;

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
      .apb_pprot         (3'd0),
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
      .bank_err_valid    ('0),
      .bank_err_type     ('0),
      .bank_err_line     ('0),
      .bank_err_syndrome ('0),
      .axm_err_valid     ('0),
      .axm_err_line      ('0),
      .axm_err_bank      ('0),
      .bank_scrub_pass   ('0),
      .bank_perf_event   ('0),
      .adp_req_event     ('0),
      .axm_ar_event      ('0),
      .axm_aw_event      ('0),
      .mnt_req_valid     (mnt_req_valid),
      .mnt_req_op        (mnt_req_op),
      .mnt_req_line      (mnt_req_line),
      .mnt_req_set       (mnt_req_set),
      .mnt_req_way       (mnt_req_way),
      .bank_mnt_take     (bank_mnt_take),
      .bank_mnt_done     (bank_mnt_done),
      .bank_mnt_status   (bank_mnt_status),
      .mnt_fence_open    (fence_open),
      .mnt_fence_close   (fence_close),
      .mnt_fence_line    (fence_line),
      .mnt_fence_mask    (fence_mask),
      .axm_fence_done    (fence_done),
      .axm_fence_err     (fence_err)
  );

  // BANK HASH
  // Bank and set of a line from the table in the interface document.
  function automatic int bank_of(logic [LA_W-1:0] line);
    if (BANKS == 1) return 0;
    if (BANKS == 2) return line[0] ^ line[SET_W+1];
    return line[1:0] ^ line[SET_W+3-:2];
  endfunction

  function automatic int set_of(logic [LA_W-1:0] line);
    if (BANKS == 1) return int'(line[SET_W-1:0]);
    if (BANKS == 2) return int'(line[SET_W:1]);
    return int'(line[SET_W+1:2]);
  endfunction

  // BANK STUBS
  // Each bank takes an offer with probability take_pct, or never while it
  // is held, and finishes its operations after a random latency in a
  // random order, at most one per cycle.
  typedef struct {
    logic [2:0] op;
    logic [LA_W-1:0] line;
    int set;
    int way;
    longint ready;
  } bank_op_t;

  bank_op_t in_flight[BANKS][$];
  bank_op_t taken_log[BANKS][$];
  bit bank_hold[BANKS];
  int fixed_latency = 0;
  int max_in_flight[BANKS];
  int status_errors = 0;

  always @(negedge clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_mnt_take[bank] <= rst_n && mnt_req_valid[bank] && !bank_hold[bank] && chance(take_pct);
      bank_mnt_done[bank] <= 1'b0;
      if (rst_n && in_flight[bank].size() > 0 && (fixed_latency > 0 || chance(70))) begin
        automatic int ready[$];
        foreach (in_flight[bank][index])
        if (in_flight[bank][index].ready <= cycle) ready.push_back(index);
        if (ready.size() > 0) begin
          automatic int pick = ready[$urandom_range(ready.size()-1, 0)];
          automatic logic [1:0] status = chance(error_pct) ? 2'($urandom_range(2, 1)) : 2'd0;
          in_flight[bank].delete(pick);
          bank_mnt_done[bank] <= 1'b1;
          bank_mnt_status[bank*2+:2] <= status;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (in_flight[bank]) in_flight[bank].delete();
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (mnt_req_valid[bank] && bank_mnt_take[bank]) begin
          bank_op_t entry;
          entry.op = mnt_req_op[bank*3+:3];
          entry.line = mnt_req_line[bank*LA_W+:LA_W];
          entry.set = int'(mnt_req_set[bank*SET_W+:SET_W]);
          entry.way = int'(mnt_req_way[bank*4+:4]);
          entry.ready = cycle + 1 +
              (fixed_latency > 0 ? fixed_latency : $urandom_range(max_latency, 0));
          in_flight[bank].push_back(entry);
          taken_log[bank].push_back(entry);
          if (in_flight[bank].size() > max_in_flight[bank])
            max_in_flight[bank] = in_flight[bank].size();
        end
        if (bank_mnt_done[bank] && bank_mnt_status[bank*2+:2] != 0) status_errors++;
      end
    end
  end

  // FENCE STUBS
  // A closed fence answers after a random latency, with an error now and
  // then. The stub checks that a fence is opened before it is closed and
  // closed only once.
  bit     fence_opened      [BANKS];
  bit     fence_closed      [BANKS];
  longint fence_ready       [BANKS];
  int     fence_latency = 8;
  int     fence_errors = 0;

  always @(negedge clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      fence_done[bank] <= 1'b0;
      if (!rst_n) begin
        fence_opened[bank] = 1'b0;
        fence_closed[bank] = 1'b0;
        continue;
      end
      if (fence_open[bank]) begin
        if (fence_opened[bank]) mismatch($sformatf("bank %0d fence opened twice", bank));
        fence_opened[bank] = 1'b1;
      end
      if (fence_close[bank]) begin
        if (!fence_opened[bank] || fence_closed[bank])
          mismatch($sformatf("bank %0d fence closed without an open fence", bank));
        fence_closed[bank] = 1'b1;
        fence_ready[bank]  = cycle + $urandom_range(fence_latency, 0);
      end else if (fence_closed[bank] && fence_ready[bank] <= cycle) begin
        automatic bit error = chance(error_pct);
        fence_done[bank] <= 1'b1;
        fence_err[bank]  <= error;
        fence_errors += int'(error);
        fence_opened[bank] = 1'b0;
        fence_closed[bank] = 1'b0;
      end
    end
  end

  // SEQUENCER MODEL
  // Offers, completions, progress and interrupts, cycle by cycle.
  typedef struct {
    bit valid;
    bit walking;
    logic [2:0] op;
    logic [LA_W-1:0] line;
    int row;
  } offer_t;

  offer_t m_offer[BANKS];
  int m_outstanding[BANKS];
  int m_finished[BANKS];
  bit m_walk_mode[BANKS];
  bit m_walk_error[BANKS];
  bit m_init_done;
  bit m_op_busy;
  bit m_op_fence;
  int m_op_bank;
  logic [1:0] m_op_status;
  logic [1:0] m_bank_status;
  bit m_flush_busy;
  bit m_flush_closed[BANKS];
  bit m_flush_fenced[BANKS];
  bit m_flush_bus_error;
  logic [BANKS-1:0] m_fence_open;
  logic [BANKS-1:0] m_fence_close;
  logic [LA_W-1:0] m_fence_line;
  logic [LA_W-1:0] m_fence_mask;
  int m_progress;
  logic [INT_W-1:0] m_int_status;
  logic [INT_W-1:0] m_int_enable;
  bit m_irq;
  logic [LA_W-1:0] m_line;
  logic [3:0] m_way;
  int m_set;
  int m_bank;
  bit access_refused = 1'b0;
  int flush_ends = 0;
  int op_ends = 0;

  function automatic bit mnt_busy();
    return !m_init_done || m_op_busy || m_flush_busy;
  endfunction

  function automatic bit refused(logic [11:0] addr, bit write, logic [31:0] data);
    if (!write) return 1'b0;
    if (addr == MNT_STATUS || addr == FLUSH_PROGRESS || addr == STATUS) return 1'b1;
    if (addr == MNT_CMD) return mnt_busy() || data[2:0] > 3'd3;
    if (addr == FLUSH_CTRL) return data[0] && mnt_busy();
    return 1'b0;
  endfunction

  task automatic model_reset();
    foreach (m_offer[bank]) begin
      m_offer[bank] = '{default: '0};
      m_outstanding[bank] = 0;
      m_finished[bank] = 0;
      m_walk_mode[bank] = 1'b0;
      m_walk_error[bank] = 1'b0;
    end
    m_init_done = 1'b0;
    m_op_busy = 1'b0;
    m_op_fence = 1'b0;
    m_op_bank = 0;
    m_op_status = '0;
    m_bank_status = '0;
    m_flush_busy = 1'b0;
    foreach (m_flush_closed[bank]) begin
      m_flush_closed[bank] = 1'b0;
      m_flush_fenced[bank] = 1'b0;
    end
    m_flush_bus_error = 1'b0;
    m_fence_open = '0;
    m_fence_close = '0;
    m_fence_line = '0;
    m_fence_mask = '0;
    m_progress = 0;
    m_int_status = '0;
    m_int_enable = '0;
    m_irq = 1'b0;
    m_line = '0;
    m_way = '0;
    m_set = 0;
    m_bank = 0;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) model_reset();
    else model_step();
  end

  task automatic model_step();
    bit write = psel && penable && pwrite && !access_refused;
    logic [31:0] bits = pwdata & {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
    logic [INT_W-1:0] set = '0;
    bit all_idle = 1'b1;
    int sum = 0;

    m_irq = |(m_int_status & m_int_enable);

    // Completions and the end of an operation or a flush
    for (int bank = 0; bank < BANKS; bank++) begin
      sum += m_finished[bank] / WAYS;
      if (m_offer[bank].valid || m_outstanding[bank] != 0) all_idle = 1'b0;
    end
    m_fence_open  = '0;
    m_fence_close = '0;
    if (m_op_busy && m_op_fence && fence_done[m_op_bank]) begin
      m_op_busy = 1'b0;
      m_op_fence = 1'b0;
      m_op_status = fence_err[m_op_bank] ? 2'd1 : m_bank_status;
      set[INT_MNT_DONE] = 1'b1;
      op_ends++;
    end else if (m_op_busy && !m_op_fence && bank_mnt_done[m_op_bank]) begin
      m_op_fence = 1'b1;
      m_bank_status = bank_mnt_status[m_op_bank*2+:2];
      m_fence_close[m_op_bank] = 1'b1;
    end
    if (m_flush_busy) begin
      bit all_fenced = 1'b1;
      for (int bank = 0; bank < BANKS; bank++) begin
        if (fence_done[bank]) begin
          m_flush_fenced[bank] = 1'b1;
          if (fence_err[bank]) m_flush_bus_error = 1'b1;
        end
        if (!m_flush_fenced[bank]) all_fenced = 1'b0;
        if (!m_flush_closed[bank] && !m_offer[bank].valid && m_outstanding[bank] == 0) begin
          m_flush_closed[bank] = 1'b1;
          m_fence_close[bank]  = 1'b1;
        end
      end
      if (all_fenced) begin
        m_flush_busy = 1'b0;
        set[INT_FLUSH_DONE] = 1'b1;
        flush_ends++;
      end
    end
    m_progress = sum;
    for (int bank = 0; bank < BANKS; bank++) begin
      bit take = m_offer[bank].valid && bank_mnt_take[bank];
      m_outstanding[bank] += int'(take) - int'(bank_mnt_done[bank]);
      if (bank_mnt_done[bank] && m_walk_mode[bank]) begin
        m_finished[bank]++;
        if (bank_mnt_status[bank*2+:2] != 0) m_walk_error[bank] = 1'b1;
      end
      if (take) begin
        if (m_offer[bank].walking && m_offer[bank].row != ROWS - 1) m_offer[bank].row++;
        else m_offer[bank].valid = 1'b0;
      end
    end

    // Register writes
    if (write && paddr == MNT_ADDR_LO)
      m_line[25:0] = bits[31:6] | (m_line[25:0] & ~pstrb_mask() [31:6]);
    if (write && paddr == MNT_ADDR_HI)
      m_line[37:26] = bits[11:0] | (m_line[37:26] & ~pstrb_mask() [11:0]);
    if (write && paddr == MNT_ROW) begin
      logic [31:0] mask = pstrb_mask();
      m_way  = (m_way & ~mask[3:0]) | bits[3:0];
      m_set  = int'((SET_W'(m_set) & ~mask[4+:SET_W]) | bits[4+:SET_W]);
      m_bank = int'(((SEL_W'(m_bank) & ~mask[24+:SEL_W]) | bits[24+:SEL_W]) & SEL_W'(BANKS - 1));
    end
    if (write && paddr == MNT_CMD) begin
      bit by_address = pwdata[2:0] <= CLEAN_INV_ADDR;
      int bank = by_address ? bank_of(m_line) : m_bank;
      m_op_busy = 1'b1;
      m_op_fence = 1'b0;
      m_op_bank = bank;
      m_fence_open[bank] = 1'b1;
      m_fence_line = by_address ? m_line : LA_W'(m_set) << (SEL_W * int'(BANKS > 1));
      m_fence_mask = by_address ? '1 : LA_W'(SETS - 1) << (SEL_W * int'(BANKS > 1));
      m_offer[bank] = '{
          valid: 1'b1,
          walking: 1'b0,
          op: pwdata[2:0],
          line: by_address ? m_line : '0,
          row: by_address ? set_of(m_line) * WAYS : m_set * WAYS + int'(m_way)
      };
      m_walk_mode[bank] = 1'b0;
    end
    if (write && paddr == FLUSH_CTRL && pwdata[0]) begin
      m_flush_busy = 1'b1;
      m_progress = 0;
      m_flush_bus_error = 1'b0;
      m_fence_open = '1;
      m_fence_line = '0;
      m_fence_mask = '0;
      for (int bank = 0; bank < BANKS; bank++) begin
        m_offer[bank] = '{valid: 1'b1, walking: 1'b1, op: CLEAN_INV_WAY, line: '0, row: 0};
        m_finished[bank] = 0;
        m_walk_mode[bank] = 1'b1;
        m_walk_error[bank] = 1'b0;
        m_flush_closed[bank] = 1'b0;
        m_flush_fenced[bank] = 1'b0;
      end
    end

    // Interrupts, a new event wins over the clear
    if (write && paddr == INT_STATUS) m_int_status = (m_int_status & ~bits[INT_W-1:0]) | set;
    else m_int_status = m_int_status | set;
    if (write && paddr == INT_ENABLE)
      m_int_enable = (m_int_enable & ~pstrb_mask() [INT_W-1:0]) | bits[INT_W-1:0];

    m_init_done = &bank_init_done;
  endtask

  function automatic logic [31:0] pstrb_mask();
    return {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] addr);
    logic [31:0] value = '0;
    case (addr)
      STATUS: value[0] = m_init_done;
      INT_STATUS: value[INT_W-1:0] = m_int_status;
      INT_ENABLE: value[INT_W-1:0] = m_int_enable;
      MNT_STATUS: begin
        bit flush_error = 1'b0;
        foreach (m_walk_error[bank]) flush_error |= m_walk_error[bank];
        flush_error |= m_flush_bus_error;
        value[0]   = mnt_busy();
        value[1]   = m_flush_busy;
        value[5:4] = m_op_status;
        value[6]   = flush_error;
      end
      MNT_ADDR_LO: value = {m_line[25:0], 6'd0};
      MNT_ADDR_HI: value[11:0] = m_line[37:26];
      MNT_ROW: begin
        value[3:0] = m_way;
        value[4+:SET_W] = SET_W'(m_set);
        value[24+:SEL_W] = SEL_W'(m_bank);
      end
      FLUSH_PROGRESS: value = 32'(m_progress);
      default: value = '0;
    endcase
    return value;
  endfunction

  // OUTPUT CHECKS
  // Every offer is compared with the model in every cycle, so the walk
  // must offer its next row in the cycle after a take.
  int progress_reads = 0;
  int last_progress = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      if (irq !== m_irq) mismatch($sformatf("irq %0d, model %0d", irq, m_irq));
      if (fence_open !== m_fence_open || fence_close !== m_fence_close)
        mismatch($sformatf(
                 "fence open %b close %b, model %b %b",
                 fence_open,
                 fence_close,
                 m_fence_open,
                 m_fence_close
                 ));
      if (fence_open != '0 && (fence_line !== m_fence_line || fence_mask !== m_fence_mask))
        mismatch($sformatf(
                 "fence scope line %h mask %h, model %h %h",
                 fence_line,
                 fence_mask,
                 m_fence_line,
                 m_fence_mask
                 ));
      for (int bank = 0; bank < BANKS; bank++) begin
        automatic offer_t offer = m_offer[bank];
        if (mnt_req_valid[bank] !== offer.valid) begin
          mismatch($sformatf(
                   "bank %0d offer valid %0d, model %0d", bank, mnt_req_valid[bank], offer.valid));
        end else if (offer.valid) begin
          if (mnt_req_op[bank*3+:3] !== offer.op
              || mnt_req_line[bank*LA_W+:LA_W] !== offer.line
              || mnt_req_set[bank*SET_W+:SET_W] !== SET_W'(offer.row / WAYS)
              || mnt_req_way[bank*4+:4] !== 4'(offer.row % WAYS))
            mismatch($sformatf(
                     "bank %0d offers op %0d line %h set %0d way %0d, model op %0d line %h row %0d",
                     bank,
                     mnt_req_op[bank*3+:3],
                     mnt_req_line[bank*LA_W+:LA_W],
                     mnt_req_set[bank*SET_W+:SET_W],
                     mnt_req_way[bank*4+:4],
                     offer.op,
                     offer.line,
                     offer.row
                     ));
        end
      end
    end
  end

  // APB MASTER
  int reads = 0;
  int writes = 0;
  int slave_errors = 0;
  logic [31:0] last_read;

  task automatic apb_access(logic [11:0] addr, bit write, logic [31:0] data, logic [3:0] strobe);
    logic [31:0] expect_data;
    bit expect_error;
    // Called at a falling edge. The setup phase starts here.
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strobe : 4'd0;
    expect_data = model_read(addr);
    expect_error = refused(addr, write, data);
    @(negedge clk);
    penable = 1'b1;
    access_refused = expect_error;
    #1;
    if (pslverr !== expect_error)
      mismatch($sformatf(
               "%s %h data %h: PSLVERR %0d, expected %0d",
               write ? "write" : "read",
               addr,
               data,
               pslverr,
               expect_error
               ));
    last_read = prdata;
    if (!write && prdata !== expect_data)
      mismatch($sformatf("read %h: %h, expected %h", addr, prdata, expect_data));
    if (!write && addr == FLUSH_PROGRESS) begin
      progress_reads++;
      if (m_flush_busy && int'(prdata) < last_progress)
        mismatch($sformatf("progress went from %0d to %0d", last_progress, prdata));
      last_progress = int'(prdata);
    end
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

  // SINGLE OPERATIONS
  int refused_commands = 0;

  task automatic wait_op_end();
    int polls = 0;
    do begin
      apb_read(MNT_STATUS);
      polls++;
      if (polls > 2000) fail("maintenance operation never finished");
    end while (last_read[0]);
  endtask

  task automatic single_operation();
    logic [2:0] op = 3'($urandom_range(3, 0));
    int before_log[BANKS];
    int target;
    foreach (taken_log[bank]) before_log[bank] = taken_log[bank].size();
    if (op <= CLEAN_INV_ADDR) begin
      logic [LA_W-1:0] line = {$urandom(), $urandom()};
      apb_write(MNT_ADDR_LO, {line[25:0], 6'($urandom())});
      apb_write(MNT_ADDR_HI, {20'($urandom()), line[37:26]});
      target = bank_of(line);
    end else begin
      logic [31:0] row = $urandom();
      apb_write(MNT_ROW, row);
      target = int'(row[24+:SEL_W] & SEL_W'(BANKS - 1));
    end
    apb_write(MNT_CMD, {29'($urandom()), op});
    if (chance(50)) begin
      // A second command or a flush while the first runs is refused.
      apb_write(chance(50) ? MNT_CMD : FLUSH_CTRL, {31'd0, 1'b1});
      refused_commands++;
    end
    if (chance(10)) begin
      apb_write(MNT_CMD, {29'd0, 3'($urandom_range(7, 4))});
      refused_commands++;
    end
    wait_op_end();
    apb_read(INT_STATUS);
    apb_write(INT_STATUS, 32'h1 << INT_MNT_DONE);
    foreach (taken_log[bank]) begin
      int expect_size = before_log[bank] + (bank == target);
      if (taken_log[bank].size() != expect_size)
        mismatch($sformatf(
                 "bank %0d took %0d operations, expected %0d",
                 bank,
                 taken_log[bank].size() - before_log[bank],
                 expect_size - before_log[bank]
                 ));
    end
    if (taken_log[target].size() > 0 && taken_log[target][$].op != op)
      mismatch($sformatf("bank %0d took op %0d, expected %0d", target, taken_log[target][$].op, op
               ));
  endtask

  // FLUSH
  // A held bank takes nothing until every other bank has finished its walk,
  // which shows that the walks do not wait for each other.
  task automatic flush(int hold_bank, bit stop_early);
    int polls = 0;
    int start_cycle;
    int before_log  [BANKS];
    foreach (taken_log[bank]) before_log[bank] = taken_log[bank].size();
    last_progress = 0;
    if (hold_bank >= 0) bank_hold[hold_bank] = 1'b1;
    apb_write(FLUSH_CTRL, 32'h1);
    start_cycle = int'(cycle);
    while (1) begin
      apb_read(FLUSH_PROGRESS);
      polls++;
      if (chance(5) && m_flush_busy) apb_write(MNT_CMD, {29'd0, 3'($urandom_range(3, 0))});
      if (chance(5) && m_flush_busy) apb_write(FLUSH_CTRL, 32'h1);
      if (chance(3)) apb_read(MNT_STATUS);
      if (stop_early && last_progress >= BANKS * SETS / 2) return;
      if (hold_bank >= 0 && bank_hold[hold_bank]) begin
        bit others_done = 1'b1;
        for (int bank = 0; bank < BANKS; bank++)
        if (bank != hold_bank && (m_offer[bank].valid || m_outstanding[bank] != 0))
          others_done = 1'b0;
        if (others_done) begin
          if (taken_log[hold_bank].size() != before_log[hold_bank])
            mismatch("held bank took an operation");
          if (!m_offer[hold_bank].valid) mismatch("held bank has no offer");
          bank_hold[hold_bank] = 1'b0;
        end
      end
      if (!m_flush_busy) break;
      if (polls > 200000) fail("flush never finished");
    end
    if (fixed_latency > 0 && int'(cycle) - start_cycle > ROWS + fixed_latency + 16)
      mismatch($sformatf(
               "flush took %0d cycles with a bank taking every cycle", int'(cycle) - start_cycle));
    apb_read(FLUSH_PROGRESS);
    if (last_read != BANKS * SETS) mismatch($sformatf("progress %0d at the end", last_read));
    apb_read(INT_STATUS);
    if (!last_read[INT_FLUSH_DONE]) mismatch("no flush interrupt");
    apb_read(MNT_STATUS);
    apb_write(INT_STATUS, 32'h1 << INT_FLUSH_DONE);

    // Every row of every bank once, in order
    foreach (taken_log[bank]) begin
      if (taken_log[bank].size() != before_log[bank] + ROWS) begin
        mismatch(
            $sformatf(
            "bank %0d took %0d flush operations", bank, taken_log[bank].size() - before_log[bank]));
        continue;
      end
      for (int row = 0; row < ROWS; row++) begin
        bank_op_t entry = taken_log[bank][before_log[bank]+row];
        if (entry.op != CLEAN_INV_WAY || entry.set != row / WAYS || entry.way != row % WAYS)
          mismatch($sformatf(
                   "bank %0d flush operation %0d is op %0d set %0d way %0d",
                   bank,
                   row,
                   entry.op,
                   entry.set,
                   entry.way
                   ));
      end
    end
    $display("flush of %0d rows per bank in %0d cycles, most in flight per bank %p", ROWS,
             int'(cycle) - start_cycle, max_in_flight);
  endtask

  // TEST SEQUENCE
  initial begin
    // Commands from the first cycle after reset are refused until every
    // bank has initialized.
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    apb_write(MNT_CMD, 32'd1);
    apb_write(FLUSH_CTRL, 32'h1);
    apb_read(MNT_STATUS);
    repeat (SETS) @(negedge clk);
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_init_done[bank] = 1'b1;
      apb_write(MNT_CMD, 32'd2);
      apb_read(STATUS);
      apb_read(MNT_STATUS);
    end
    apb_read(MNT_STATUS);
    apb_write(INT_ENABLE, 32'h60);

    for (int op = 0; op < operations; op++) single_operation();

    for (int index = 0; index < flushes; index++) flush(-1, 1'b0);
    flush(chance(50) ? 0 : BANKS - 1, 1'b0);
    for (int op = 0; op < operations / 4; op++) single_operation();

    // A flush cut short by reset, then a full one
    flush(-1, 1'b1);
    #2 rst_n = 1'b0;
    bank_init_done = '0;
    foreach (bank_hold[bank]) bank_hold[bank] = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    apb_write(FLUSH_CTRL, 32'h1);
    repeat (4) @(negedge clk);
    bank_init_done = '1;
    repeat (2) @(negedge clk);
    apb_write(INT_ENABLE, 32'h60);
    foreach (taken_log[bank]) taken_log[bank].delete();
    flush(-1, 1'b0);

    // Banks that take every cycle and finish after a fixed time keep many
    // operations in flight.
    take_pct = 100;
    fixed_latency = 40;
    fence_latency = 2;
    foreach (max_in_flight[bank]) max_in_flight[bank] = 0;
    flush(-1, 1'b0);
    foreach (max_in_flight[bank])
    if (max_in_flight[bank] < 20)
      mismatch($sformatf("bank %0d had at most %0d operations in flight", bank, max_in_flight[bank]
               ));
    fixed_latency = 0;

    $display("reads %0d, writes %0d, PSLVERR %0d, operations %0d, flushes %0d, progress reads %0d",
             reads, writes, slave_errors, op_ends, flush_ends, progress_reads);
    $display("refused commands tried %0d, operations with an error status %0d", refused_commands,
             status_errors);
    $display("fence errors %0d", fence_errors);
    if (error_pct > 0 && fence_errors == 0) mismatch("no fence answered with an error");
    if (op_ends < operations || flush_ends < flushes + 3) mismatch("too few operations ended");
    if (errors > 0) fail($sformatf("%0d mismatches", errors));
    passed = 1'b1;
    $finish;
  end

  final if (passed) $display("TEST PASSED");

endmodule
