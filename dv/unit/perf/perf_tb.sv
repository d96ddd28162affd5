// Testbench for the performance counters and the error counts behind cl2_regs.
module perf_tb;

  parameter int BANKS = 4;
  parameter int SETS = 16;
  parameter int HAS_PREFETCH = 1;
  parameter int HAS_ATOMICS = 1;
  parameter int HAS_IO = 1;
  parameter int HAS_ECC = 1;
  parameter int HAS_COUNTERS = 1;

  localparam int LA_W = 38;
  localparam int PORTS = 2;
  localparam int ERR_PORTS = 4;
  localparam int SOURCES = BANKS * ERR_PORTS;
  localparam int CORES = 8;
  localparam int EVENTS = 13;
  localparam int SET_W = $clog2(SETS);
  localparam int SLOTS = 76;
  localparam int MAX_REPORTS = 10;

  // Register map, typed in from the register table.
  localparam logic [11:0] INT_STATUS = 12'h010;
  localparam logic [11:0] ERR_INFO = 12'h080;
  localparam logic [11:0] ERR_CLEAR = 12'h08C;
  localparam logic [11:0] CNT_ECC_CORR = 12'h090;
  localparam logic [11:0] CNT_ECC_UNCORR = 12'h094;
  localparam logic [11:0] CNT_BUS_ERR = 12'h098;
  localparam logic [11:0] CNT_PROTO_ERR = 12'h09C;
  localparam logic [11:0] ERR_OVERFLOW = 12'h0A0;
  localparam logic [11:0] PERF_CTRL = 12'h400;
  localparam logic [11:0] PERF_CORE_REQ = 12'h480;
  localparam logic [11:0] PERF_AXI = 12'h4C0;
  localparam logic [11:0] PERF_BANK = 12'h600;

  // PLUSARGS
  int max_cycles;
  int operations;
  int event_pct;

  initial begin
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("ops=%d", operations)) operations = 6000;
    if (!$value$plusargs("events=%d", event_pct)) event_pct = 30;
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
  logic [            31:0] prdata;
  logic                    pready;
  logic                    pslverr;
  logic                    irq;
  logic [           143:0] part_mask;
  logic                    mask_write;
  logic                    init_done;
  logic [            23:0] scrub_interval;
  logic [       CORES-1:0] pf_enable;
  logic [     CORES*3-1:0] pf_degree;
  logic [     CORES*4-1:0] pf_distance;
  logic [             5:0] pf_threshold;
  logic [       BANKS-1:0] bank_init_done = '1;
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
      .bank_mnt_take     ('0),
      .bank_mnt_done     ('0),
      .bank_mnt_status   ('0),
      .mnt_fence_open    (),
      .mnt_fence_close   (),
      .mnt_fence_line    (),
      .mnt_fence_mask    (),
      .axm_fence_done    ('0),
      .axm_fence_err     ('0)
  );

  // COUNTER MODEL
  // Slots: bank b event e at 16*b+e, core c at 64+c, AXI port p reads at
  // 72+2*p and writes at 73+2*p. An event at the inputs in cycle t is
  // counted at the end of t+1 unless the counters are frozen in t+1, or the
  // counter is written or cleared in t+1.
  logic [47:0] m_count[SLOTS];
  bit m_carry_pending[SLOTS];  // the low half wrapped at the last edge
  bit m_freeze;
  bit m_snapshot_valid;
  int m_snapshot_slot;
  logic [15:0] m_snapshot;
  logic [SLOTS-1:0] pending;
  longint events_counted = 0;

  function automatic bit slot_built(int slot);
    int kind = slot % 16;
    if (HAS_COUNTERS == 0) return 1'b0;
    if (slot >= 64) return 1'b1;
    if (slot / 16 >= BANKS || kind >= EVENTS) return 1'b0;
    if (HAS_ECC == 0 && (kind == 11 || kind == 12)) return 1'b0;
    if (HAS_PREFETCH == 0 && (kind == 9 || kind == 10)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit slot_exists(int slot);
    return slot >= 64 || (slot % 16) < EVENTS;
  endfunction

  function automatic logic [11:0] slot_addr(int slot);
    if (slot >= 72) return PERF_AXI + 12'(8 * (slot - 72));
    if (slot >= 64) return PERF_CORE_REQ + 12'(8 * (slot - 64));
    return PERF_BANK + 12'(128 * (slot / 16) + 8 * (slot % 16));
  endfunction

  function automatic int addr_slot(logic [11:0] addr);
    if (addr >= PERF_CORE_REQ && addr < PERF_CORE_REQ + 64) return 64 + (addr - PERF_CORE_REQ) / 8;
    if (addr >= PERF_AXI && addr < PERF_AXI + 32) return 72 + (addr - PERF_AXI) / 8;
    if (addr >= PERF_BANK && addr < PERF_BANK + 512) begin
      int slot = 16 * ((addr - PERF_BANK) / 128) + ((addr - PERF_BANK) % 128) / 8;
      if (slot_exists(slot)) return slot;
    end
    return -1;
  endfunction

  function automatic logic [SLOTS-1:0] input_events();
    logic [SLOTS-1:0] value = '0;
    for (int bank = 0; bank < BANKS; bank++)
    for (int kind = 0; kind < EVENTS; kind++)
    value[16*bank+kind] = bank_perf_event[bank*EVENTS+kind];
    for (int core = 0; core < CORES; core++) value[64+core] = adp_req_event[core];
    for (int port = 0; port < PORTS; port++) begin
      value[72+2*port] = axm_ar_event[port];
      value[73+2*port] = axm_aw_event[port];
    end
    return value;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strobe);
    logic [31:0] value = old;
    for (int lane = 0; lane < 4; lane++) if (strobe[lane]) value[lane*8+:8] = data[lane*8+:8];
    return value;
  endfunction

  task automatic model_reset();
    foreach (m_count[slot]) begin
      m_count[slot] = '0;
      m_carry_pending[slot] = 1'b0;
    end
    m_freeze = 1'b0;
    m_snapshot_valid = 1'b0;
    pending = '0;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) model_reset();
    else model_step();
  end

  task automatic model_step();
    bit write = psel && penable && pready && pwrite && !pslverr;
    int slot = write ? addr_slot(paddr) : -1;
    bit clear = write && paddr == PERF_CTRL && pstrb[0] && pwdata[1] && HAS_COUNTERS != 0;
    for (int index = 0; index < SLOTS; index++) begin
      m_carry_pending[index] = 1'b0;
      if (!slot_built(index)) continue;
      if (clear) begin
        m_count[index] = '0;
      end else if (index == slot) begin
        if (paddr[2] == 1'b0) m_count[index][31:0] = merge(m_count[index][31:0], pwdata, pstrb);
        else m_count[index][47:32] = 16'(merge({16'd0, m_count[index][47:32]}, pwdata, pstrb));
      end else if (pending[index] && !m_freeze) begin
        m_count[index] = m_count[index] + 1'b1;
        m_carry_pending[index] = m_count[index][31:0] == 0;
        events_counted++;
      end
    end
    if (write && paddr == PERF_CTRL && pstrb[0] && HAS_COUNTERS != 0) m_freeze = pwdata[0];
    pending = input_events();
  endtask

  // Read value of a read at addr whose access phase starts now.
  function automatic logic [31:0] model_read(logic [11:0] addr);
    int slot = addr_slot(addr);
    if (addr == PERF_CTRL) return {31'd0, m_freeze};
    if (slot < 0 || !slot_built(slot)) return '0;
    if (addr[2] == 1'b0) return m_count[slot][31:0];
    if (m_snapshot_valid && m_snapshot_slot == slot) return {16'd0, m_snapshot};
    return {16'd0, m_count[slot][47:32]};
  endfunction

  // APB MASTER
  int reads = 0;
  int writes = 0;
  int snapshot_pairs = 0;
  int snapshot_carries = 0;
  logic [31:0] last_read;

  // Called at a falling edge. The setup phase starts here. The counters are
  // read as they stand at the start of the access phase, and offsets 0x400
  // to 0x7FF answer after one wait state.
  task automatic apb_access(logic [11:0] addr, bit write, logic [31:0] data, logic [3:0] strobe,
                            bit check = 1'b1);
    logic [31:0] expect_data;
    bit perf = addr == PERF_CTRL || addr_slot(addr) >= 0;
    int slot = addr_slot(addr);
    int waits = 0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strobe : 4'd0;
    @(negedge clk);
    penable = 1'b1;
    expect_data = model_read(addr);
    if (!write) begin
      if (slot >= 0 && addr[2] == 1'b1 && m_snapshot_valid && m_snapshot_slot == slot) begin
        snapshot_pairs++;
      end
      m_snapshot_valid = HAS_COUNTERS != 0 && slot >= 0 && addr[2] == 1'b0;
      if (m_snapshot_valid) begin
        m_snapshot_slot = slot;
        m_snapshot = m_count[slot][47:32];
        if (m_carry_pending[slot]) snapshot_carries++;
      end
    end
    #1;
    while (pready !== 1'b1 && waits < 4) begin
      @(negedge clk);
      #1;
      waits++;
    end
    if (waits != (addr[11:10] == 2'b01 ? 1 : 0))
      mismatch($sformatf("%0d wait states at %h", waits, addr));
    if (pslverr !== 1'b0) mismatch($sformatf("PSLVERR at %h", addr));
    last_read = prdata;
    if (!write && perf && check && prdata !== expect_data)
      mismatch($sformatf("read %h: %h, expected %h", addr, prdata, expect_data));
    if (write) writes++;
    else reads++;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] value);
    apb_access(addr, 1'b0, 32'd0, 4'd0);
    value = last_read;
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe = 4'hF);
    apb_access(addr, 1'b1, data, strobe);
  endtask

  // Reads both halves, low first, and checks them against the model.
  task automatic read_counter(int slot, output logic [47:0] value);
    logic [31:0] low;
    logic [31:0] high;
    apb_read(slot_addr(slot), low);
    apb_read(slot_addr(slot) + 4, high);
    value = {high[15:0], low};
  endtask

  // EVENT SOURCES
  // Each slot has its own rate, and a few slots are kept busy every cycle.
  bit events_on = 1'b0;
  int rate[SLOTS];
  logic [SLOTS-1:0] hot = '0;

  always @(negedge clk) begin
    automatic logic [SLOTS-1:0] fire = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      fire[slot] = hot[slot] || (events_on && chance(rate[slot]));
    end
    for (int bank = 0; bank < BANKS; bank++)
    for (int kind = 0; kind < EVENTS; kind++)
    bank_perf_event[bank*EVENTS+kind] <= fire[16*bank+kind];
    for (int core = 0; core < CORES; core++) adp_req_event[core] <= fire[64+core];
    for (int port = 0; port < PORTS; port++) begin
      axm_ar_event[port] <= fire[72+2*port];
      axm_aw_event[port] <= fire[73+2*port];
    end
  end

  function automatic int random_slot();
    int slot;
    do
    slot = $urandom_range(SLOTS - 1, 0);
    while (!slot_exists(
        slot
    ) || (slot < 64 && slot / 16 >= BANKS));
    return slot;
  endfunction

  // RANDOM TRAFFIC
  task automatic random_operation();
    int pick = $urandom_range(99, 0);
    int slot = random_slot();
    logic [31:0] value;
    if (pick < 45) begin
      // Pair of reads, low then high
      apb_read(slot_addr(slot), value);
      if (chance(90)) apb_read(slot_addr(slot) + 4, value);
    end else if (pick < 55) begin
      apb_read(slot_addr(slot) + 4, value);
    end else if (pick < 80) begin
      // Writes near the top of the low half make carries frequent.
      logic [31:0] data = chance(60) ? 32'hFFFF_FFF0 | 32'($urandom_range(15, 0)) : $urandom();
      logic [ 3:0] strobe = chance(75) ? 4'hF : 4'($urandom());
      apb_write(slot_addr(slot) + (chance(30) ? 4 : 0), data, strobe);
    end else if (pick < 90) begin
      apb_write(PERF_CTRL, {30'd0, chance(2), chance(30)}, chance(90) ? 4'h1 : 4'h0);
    end else begin
      apb_read(PERF_CTRL, value);
    end
    if (chance(20)) repeat ($urandom_range(4, 1)) @(negedge clk);
  endtask

  // DIRECTED CASES
  // A low half read in the cycle its carry is pending must pair with the
  // high half that already includes it.
  task automatic carry_snapshots();
    int slots[$] = '{64 + 3, 72 + 3, 16 * (BANKS - 1), 16 * (BANKS - 1) + 8};
    logic [47:0] value;
    if (HAS_COUNTERS == 0) return;
    foreach (slots[index]) begin
      int slot = slots[index];
      int carries = snapshot_carries;
      for (int delay = 0; delay < 8; delay++) begin
        hot[slot] = 1'b1;
        apb_write(slot_addr(slot) + 4, 32'h0000_1234 + delay);
        apb_write(slot_addr(slot), 32'hFFFF_FFFE);
        repeat (delay) @(negedge clk);
        read_counter(slot, value);
        hot[slot] = 1'b0;
        if (value[47:32] == 16'h1234 + delay && value[31:0] < 32'hFFFF_FFF0)
          mismatch($sformatf("counter %h after its low half wrapped", value));
      end
      if (snapshot_carries == carries)
        mismatch($sformatf("no low half of slot %0d read with its carry pending", slot));
    end
  endtask

  // Freeze stops every counter, clear zeroes every counter.
  task automatic freeze_and_clear();
    logic [47:0] frozen[SLOTS];
    logic [47:0] after;
    if (HAS_COUNTERS == 0) return;
    events_on = 1'b1;
    apb_write(PERF_CTRL, 32'h1);
    for (int slot = 0; slot < SLOTS; slot++) if (slot_built(slot)) read_counter(slot, frozen[slot]);
    repeat (50) @(negedge clk);
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!slot_built(slot)) continue;
      read_counter(slot, after);
      if (after != frozen[slot]) mismatch($sformatf("slot %0d moved while frozen", slot));
    end
    apb_write(PERF_CTRL, 32'h0);
    repeat (50) @(negedge clk);
    apb_write(PERF_CTRL, 32'h2);
    events_on = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!slot_built(slot)) continue;
      read_counter(slot, after);
      // At most the events of the cycles since the clear
      if (after > 48'd8) mismatch($sformatf("slot %0d at %0d after clear", slot, after));
    end
  endtask

  // A write wins over the event of its cycle: with an event every cycle the
  // read that follows the write returns the written value plus the one event
  // of its setup cycle.
  task automatic write_against_event();
    int slot = 72;
    logic [31:0] value;
    if (HAS_COUNTERS == 0) return;
    hot[slot] = 1'b1;
    repeat (3) @(negedge clk);
    for (int index = 0; index < 4; index++) begin
      apb_write(slot_addr(slot), 32'h100 * index);
      apb_read(slot_addr(slot), value);
      if (value != 32'h100 * index + 1)
        mismatch($sformatf(
                 "write of %h read back as %h with an event every cycle", 32'h100 * index, value));
    end
    hot[slot] = 1'b0;
  endtask

  // ERROR EVENTS
  task automatic pulse_errors(logic [SOURCES-1:0] valid, logic [2:0] kind, logic [PORTS-1:0] axm);
    for (int source = 0; source < SOURCES; source++) begin
      bank_err_type[source*3+:3] <= kind;
      bank_err_line[source*LA_W+:LA_W] <= LA_W'(source + 1);
      bank_err_syndrome[source*8+:8] <= 8'(source + 8'h40);
    end
    for (int port = 0; port < PORTS; port++) begin
      axm_err_line[port*LA_W+:LA_W] <= LA_W'(port + 100);
      axm_err_bank[port*2+:2] <= 2'(BANKS - 1);
    end
    bank_err_valid <= valid;
    axm_err_valid  <= axm;
    @(negedge clk);
    bank_err_valid <= '0;
    axm_err_valid  <= '0;
    repeat (3) @(negedge clk);
  endtask

  task automatic expect_read(logic [11:0] addr, logic [31:0] expect_value, string what);
    logic [31:0] value;
    apb_read(addr, value);
    if (value !== expect_value)
      mismatch($sformatf("%s: %h, expected %h", what, value, expect_value));
  endtask

  task automatic reset_error_state();
    apb_write(ERR_CLEAR, 32'h1);
    apb_write(INT_STATUS, 32'h7F);
    for (int index = 0; index < 4; index++) apb_write(CNT_ECC_CORR + 12'(4 * index), 32'd0);
    apb_write(ERR_OVERFLOW, 32'd0);
  endtask

  task automatic error_events();
    logic [SOURCES-1:0] two = '0;
    logic [SOURCES-1:0] all = '1;
    if (BANKS < 2) begin
      two[0] = 1'b1;
      two[ERR_PORTS-1] = 1'b1;
    end else begin
      two[0] = 1'b1;
      two[ERR_PORTS] = 1'b1;
    end

    // Two corrected errors in one cycle, from two banks where there are
    reset_error_state();
    pulse_errors(two, 3'd1, '0);
    expect_read(CNT_ECC_CORR, 32'd2, "two corrected errors counted");
    expect_read(ERR_INFO, 32'h0000_4003, "lowest bank logged");
    expect_read(ERR_OVERFLOW, 32'd1, "second event counted as overflow");

    // Every port of every bank and both AXI masters in one cycle
    reset_error_state();
    pulse_errors(all, 3'd5, 2'b11);
    expect_read(CNT_PROTO_ERR, 32'(SOURCES), "protocol errors of every port counted");
    expect_read(CNT_BUS_ERR, 32'd2, "writeback errors of both masters counted");
    expect_read(ERR_OVERFLOW, 32'(SOURCES + 1), "all but one counted as overflow");
    // With one bank the writeback errors rank ahead of its protocol errors.
    expect_read(ERR_INFO, BANKS > 1 ? 32'h0000_400B : 32'h0000_0009, "bank 0 error logged");

    // With the log already full every event is overflow
    pulse_errors(two, 3'd2, '0);
    expect_read(CNT_ECC_UNCORR, 32'd2, "uncorrectable errors counted with the log full");
    expect_read(ERR_OVERFLOW, 32'(SOURCES + 3), "events behind a full log counted as overflow");
  endtask

  // TEST SEQUENCE
  initial begin
    logic [47:0] value;
    int hot_slot;
    foreach (rate[slot]) rate[slot] = $urandom_range(event_pct, 0);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // Every counter reads zero after reset.
    for (int slot = 0; slot < SLOTS; slot++) if (slot_exists(slot)) read_counter(slot, value);

    error_events();
    carry_snapshots();
    write_against_event();
    freeze_and_clear();

    // Random traffic with random events, a few slots busy every cycle.
    events_on = 1'b1;
    for (int index = 0; index < 4; index++) hot[random_slot()] = 1'b1;
    for (int op = 0; op < operations; op++) random_operation();
    events_on = 1'b0;
    hot = '0;
    repeat (4) @(negedge clk);
    for (int slot = 0; slot < SLOTS; slot++) if (slot_exists(slot)) read_counter(slot, value);

    // A lean build has no counter that reads anything but zero.
    if (HAS_COUNTERS == 0) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (!slot_exists(slot)) continue;
        apb_write(slot_addr(slot), 32'hFFFF_FFFF);
        apb_read(slot_addr(slot), value[31:0]);
        if (value[31:0] != 0) mismatch($sformatf("slot %0d reads %h in a lean build", slot, value));
      end
    end

    $display("reads %0d, writes %0d, events counted %0d, LO-HI pairs %0d, pairs with a carry %0d",
             reads, writes, events_counted, snapshot_pairs, snapshot_carries);
    if (HAS_COUNTERS != 0 && (events_counted < 20000 || snapshot_pairs < 1000))
      mismatch("too few events, pairs or carries reached the model");
    if (errors > 0) fail($sformatf("%0d mismatches", errors));
    passed = 1'b1;
    $finish;
  end

  final if (passed) $display("TEST PASSED");

endmodule
