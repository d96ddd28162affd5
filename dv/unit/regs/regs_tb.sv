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
  localparam int MASKS = 9;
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

  // PLUSARGS
  int max_cycles;
  int operations;
  int event_pct;

  initial begin
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 400000;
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
  logic                  psel = 1'b0;
  logic                  penable = 1'b0;
  logic                  pwrite = 1'b0;
  logic [          11:0] paddr = '0;
  logic [          31:0] pwdata = '0;
  logic [           3:0] pstrb = '0;
  logic [           2:0] pprot = '0;
  logic [          31:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;
  logic [  MASKS*16-1:0] part_mask;
  logic                  mask_write;
  logic                  init_done;
  logic [     BANKS-1:0] bank_init_done = '0;
  logic [     BANKS-1:0] bank_err_valid = '0;
  logic [   BANKS*3-1:0] bank_err_type = '0;
  logic [BANKS*LA_W-1:0] bank_err_line = '0;
  logic [   BANKS*8-1:0] bank_err_syndrome = '0;
  logic [     PORTS-1:0] axm_err_valid = '0;
  logic [PORTS*LA_W-1:0] axm_err_line = '0;
  logic [   PORTS*2-1:0] axm_err_bank = '0;

  cl2_regs #(
      .BANKS       (BANKS),
      .SETS        (SETS),
      .HAS_PREFETCH(HAS_PREFETCH),
      .HAS_ATOMICS (HAS_ATOMICS),
      .HAS_IO      (HAS_IO),
      .HAS_ECC     (HAS_ECC),
      .HAS_COUNTERS(HAS_COUNTERS)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .apb_psel         (psel),
      .apb_penable      (penable),
      .apb_pwrite       (pwrite),
      .apb_paddr        (paddr),
      .apb_pwdata       (pwdata),
      .apb_pstrb        (pstrb),
      .apb_pprot        (pprot),
      .apb_prdata       (prdata),
      .apb_pready       (pready),
      .apb_pslverr      (pslverr),
      .irq              (irq),
      .ctl_part_mask    (part_mask),
      .ctl_mask_write   (mask_write),
      .ctl_init_done    (init_done),
      .bank_init_done   (bank_init_done),
      .bank_err_valid   (bank_err_valid),
      .bank_err_type    (bank_err_type),
      .bank_err_line    (bank_err_line),
      .bank_err_syndrome(bank_err_syndrome),
      .axm_err_valid    (axm_err_valid),
      .axm_err_line     (axm_err_line),
      .axm_err_bank     (axm_err_bank)
  );

  // REGISTER MODEL
  // Error events are registered at the block boundary, so an event pulsed in
  // cycle t changes the registers at the end of t+1. An APB write changes
  // them at the end of its access cycle, and read data is the value in the
  // setup cycle.
  logic [4:0] m_int_status;
  logic [4:0] m_int_enable;
  logic [15:0] m_mask[MASKS];
  logic [31:0] m_counter[4];
  logic m_log_valid;
  logic [2:0] m_log_type;
  logic [7:0] m_log_syndrome;
  logic [1:0] m_log_bank;
  logic [LA_W-1:0] m_log_line;
  logic m_init_done;
  logic m_mask_write;
  logic m_irq;

  typedef struct {
    logic [BANKS-1:0]      bank_valid;
    logic [BANKS*3-1:0]    bank_type;
    logic [BANKS*LA_W-1:0] bank_line;
    logic [BANKS*8-1:0]    bank_syndrome;
    logic [PORTS-1:0]      axm_valid;
    logic [PORTS*LA_W-1:0] axm_line;
    logic [PORTS*2-1:0]    axm_bank;
  } events_t;
  events_t pending;

  int logged = 0;
  int counted = 0;

  function automatic logic [31:0] expected_build();
    logic [31:0] value = '0;
    value[2:0] = 3'(BANKS);
    value[7:4] = 4'($clog2(SETS));
    // Units not built in this release read as absent.
    value[11]  = (HAS_ECC != 0);
    return value;
  endfunction

  // Bits 1:0 of the address are ignored.
  function automatic logic [11:0] word(logic [11:0] addr);
    return {addr[11:2], 2'b00};
  endfunction

  function automatic bit mapped(logic [11:0] byte_addr);
    logic [11:0] addr = word(byte_addr);
    if (addr <= INT_ENABLE) return 1'b1;
    if (addr >= PART_MASK_CORE0 && addr <= PART_MASK_IO) return 1'b1;
    if (addr >= ERR_INFO && addr <= CNT_BASE + 12) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit read_only(logic [11:0] byte_addr);
    logic [11:0] addr = word(byte_addr);
    return addr == ID || addr == VERSION || addr == BUILD || addr == STATUS || addr == ERR_INFO
        || addr == ERR_ADDR_LO || addr == ERR_ADDR_HI;
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] byte_addr);
    logic [11:0] addr = word(byte_addr);
    logic [31:0] value = '0;
    if (!mapped(addr)) return '0;
    case (addr)
      ID: value = 32'h434C_3200;
      VERSION: value = 32'h0001_0000;
      BUILD: value = expected_build();
      STATUS: value[0] = m_init_done;
      INT_STATUS: value[4:0] = m_int_status;
      INT_ENABLE: value[4:0] = m_int_enable;
      ERR_INFO: begin
        value[0] = m_log_valid;
        value[3:1] = m_log_type;
        value[15:8] = m_log_syndrome;
        value[17:16] = m_log_bank;
      end
      ERR_ADDR_LO: value = {m_log_line[25:0], 6'd0};
      ERR_ADDR_HI: value[11:0] = m_log_line[37:26];
      ERR_CLEAR: value = '0;
      default: begin
        if (addr >= PART_MASK_CORE0 && addr <= PART_MASK_IO)
          value[15:0] = m_mask[(addr-PART_MASK_CORE0)/4];
        else value = m_counter[(addr-CNT_BASE)/4];
      end
    endcase
    return value;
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

  task automatic model_reset();
    m_int_status = '0;
    m_int_enable = '0;
    foreach (m_mask[index]) m_mask[index] = '0;
    foreach (m_counter[index]) m_counter[index] = '0;
    m_log_valid = 1'b0;
    m_log_type = '0;
    m_log_syndrome = '0;
    m_log_bank = '0;
    m_log_line = '0;
    m_init_done = 1'b0;
    m_mask_write = 1'b0;
    m_irq = 1'b0;
    pending = '{default: '0};
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) model_reset();
    else model_step();
  end

  task automatic model_step();
    logic [11:0] addr = word(paddr);
    bit write = psel && penable && pwrite && mapped(addr) && !read_only(addr);
    logic [31:0] bits = pwdata & {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
    logic [4:0] set = '0;
    int add[4] = '{0, 0, 0, 0};
    bit clear_log = write && addr == ERR_CLEAR && bits[0];
    bit found = 1'b0;

    m_irq = |(m_int_status & m_int_enable);

    // Events of the cycle before
    for (int bank = 0; bank < BANKS; bank++) begin
      logic [2:0] kind = pending.bank_type[bank*3+:3];
      if (pending.bank_valid[bank] && counter_of(kind) >= 0) begin
        set[kind-1] = 1'b1;
        add[counter_of(kind)]++;
      end
    end
    for (int port = 0; port < PORTS; port++) begin
      if (pending.axm_valid[port]) begin
        set[3] = 1'b1;
        add[2]++;
      end
    end

    // Log the lowest bank, and on a tie the lower type
    if (!m_log_valid || clear_log) begin
      for (int bank = 0; bank < BANKS && !found; bank++) begin
        logic [2:0] kind = pending.bank_type[bank*3+:3];
        if (pending.bank_valid[bank] && counter_of(kind) >= 0) begin
          found = 1'b1;
          m_log_type = kind;
          m_log_syndrome = pending.bank_syndrome[bank*8+:8];
          m_log_line = pending.bank_line[bank*LA_W+:LA_W];
          m_log_bank = 2'(bank);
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
    if (write && addr == INT_STATUS) m_int_status = (m_int_status & ~bits[4:0]) | set;
    else m_int_status = m_int_status | set;
    if (write && addr == INT_ENABLE) m_int_enable = merge({27'd0, m_int_enable}, pwdata, pstrb);

    // Counters, a write wins over the events of that cycle
    for (int index = 0; index < 4; index++) begin
      if (write && addr == CNT_BASE + 12'(4 * index)) begin
        m_counter[index] = merge(m_counter[index], pwdata, pstrb);
      end else begin
        longint sum = longint'(m_counter[index]) + add[index];
        m_counter[index] = (sum > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(sum);
        counted += add[index];
      end
    end

    // Masks
    m_mask_write = 1'b0;
    if (write && addr >= PART_MASK_CORE0 && addr <= PART_MASK_IO) begin
      int index = (addr - PART_MASK_CORE0) / 4;
      m_mask[index] = merge({16'd0, m_mask[index]}, pwdata, pstrb);
      m_mask_write  = 1'b1;
    end

    m_init_done = &bank_init_done;

    pending.bank_valid = bank_err_valid;
    pending.bank_type = bank_err_type;
    pending.bank_line = bank_err_line;
    pending.bank_syndrome = bank_err_syndrome;
    pending.axm_valid = axm_err_valid;
    pending.axm_line = axm_err_line;
    pending.axm_bank = axm_err_bank;
  endtask

  // OUTPUT CHECKS
  always @(negedge clk) begin
    if (!rst_n && (pready !== 1'b0 || pslverr !== 1'b0 || irq !== 1'b0))
      mismatch("PREADY, PSLVERR or irq high in reset");
    if (rst_n) begin
      logic [MASKS*16-1:0] masks;
      for (int index = 0; index < MASKS; index++) masks[index*16+:16] = m_mask[index];
      if (irq !== m_irq) mismatch($sformatf("irq %0d, model %0d", irq, m_irq));
      if (part_mask !== masks) mismatch("ctl_part_mask differs from the model");
      if (mask_write !== m_mask_write) mismatch("ctl_mask_write differs from the model");
      if (init_done !== m_init_done) mismatch("ctl_init_done differs from the model");
      if (pready !== 1'b1) mismatch("PREADY low");
    end
  end

  // APB MASTER
  int reads = 0;
  int writes = 0;
  int slave_errors = 0;

  task automatic apb_access(logic [11:0] addr, bit write, logic [31:0] data, logic [3:0] strobe);
    logic [31:0] expect_data;
    bit expect_error;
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
    expect_error = !mapped(addr) || (write && read_only(addr));
    @(negedge clk);
    penable = 1'b1;
    #1;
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
  logic [BANKS-1:0] directed_bank = '0;
  logic [2:0] directed_type[BANKS];
  logic [PORTS-1:0] directed_axm = '0;
  logic [1:0] directed_axm_bank[PORTS];

  always @(negedge clk) begin
    bank_err_valid <= '0;
    axm_err_valid  <= '0;
    if (rst_n && !events_on) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (directed_bank[bank]) begin
          bank_err_valid[bank] <= 1'b1;
          bank_err_type[bank*3+:3] <= directed_type[bank];
          bank_err_line[bank*LA_W+:LA_W] <= {$urandom(), $urandom()};
          bank_err_syndrome[bank*8+:8] <= 8'($urandom());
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
      for (int bank = 0; bank < BANKS; bank++) begin
        if (chance(event_pct)) begin
          logic [2:0] kind;
          kind = chance(90) ? 3'($urandom_range(5, 1)) : 3'($urandom_range(7, 6));
          if (chance(3)) kind = 3'd0;
          bank_err_valid[bank] <= 1'b1;
          bank_err_type[bank*3+:3] <= kind;
          bank_err_line[bank*LA_W+:LA_W] <= {$urandom(), $urandom()};
          bank_err_syndrome[bank*8+:8] <= 8'($urandom());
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
      if (addr >= CNT_BASE && addr <= CNT_BASE + 12 && chance(50))
        data = 32'hFFFF_FFF0 | 32'($urandom_range(15, 0));
      if (addr == ERR_CLEAR && chance(70)) data[0] = 1'b1;
      apb_write(addr, data, strobe);
    end else begin
      apb_read(addr);
    end
    if (chance(20)) repeat ($urandom_range(3, 1)) @(negedge clk);
  endtask

  // One cycle of chosen events, optionally with an APB write whose access
  // phase meets them in the register stage.
  task automatic directed_case(int bank_a, logic [2:0] type_a, int bank_b, logic [2:0] type_b,
                               int axm_bank, logic [11:0] write_addr, logic [31:0] write_data);
    apb_write(ERR_CLEAR, 32'd1);
    apb_write(INT_STATUS, 32'h1F);
    if (bank_a >= 0 && bank_a < BANKS) begin
      directed_bank[bank_a] = 1'b1;
      directed_type[bank_a] = type_a;
    end
    if (bank_b >= 0 && bank_b < BANKS) begin
      directed_bank[bank_b] = 1'b1;
      directed_type[bank_b] = type_b;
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
    int last = BANKS - 1;
    directed_case(0, 3'd5, -1, 3'd0, 0, 12'hFFF, 0);  // protocol against writeback, same bank
    directed_case(last, 3'd3, -1, 3'd0, last, 12'hFFF, 0);  // fill bus against writeback
    directed_case(last, 3'd1, last - 1, 3'd5, -1, 12'hFFF, 0);  // lowest bank first
    directed_case(0, 3'd2, -1, 3'd0, -1, ERR_CLEAR, 32'd1);  // clear and a new error
    directed_case(0, 3'd1, -1, 3'd0, -1, INT_STATUS, 32'h1);  // clear and a set of one bit
    directed_case(0, 3'd1, -1, 3'd0, -1, CNT_BASE, 32'h55);  // counter write and an event
    directed_case(-1, 3'd0, -1, 3'd0, last, CNT_BASE + 8, 32'hFFFF_FFFF);
  endtask

  task automatic check_all_reads();
    foreach (targets[index]) apb_read(targets[index]);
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
        CNT_BASE + 12
    };
    for (int core = 0; core < 8; core++) targets.push_back(PART_MASK_CORE0 + 12'(4 * core));

    // APB is used in the first cycle after reset.
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    apb_read(ID);
    check_all_reads();

    // Every address: mapped ones answer, the rest give PSLVERR.
    for (int addr = 0; addr < 4096; addr++) apb_read(12'(addr));
    for (int addr = 0; addr < 256; addr++) apb_write(12'(addr), $urandom(), 4'hF);
    check_all_reads();

    // Initialization done only when every bank is.
    for (int bank = 0; bank < BANKS; bank++) begin
      apb_read(STATUS);
      bank_init_done[bank] = 1'b1;
      repeat (2) @(negedge clk);
    end
    apb_read(STATUS);

    // Same-cycle meetings of events and writes.
    apb_write(INT_ENABLE, 32'h1F);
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
    apb_write(INT_STATUS, 32'h1F);
    @(negedge clk);
    if (irq !== 1'b0) mismatch("irq still high after INT_STATUS cleared");

    $display("reads %0d, writes %0d, PSLVERR %0d, events logged %0d, counted %0d", reads, writes,
             slave_errors, logged, counted);
    if (logged < 20 || counted < 1000) mismatch("too few events reached the model");
    for (int index = 0; index < 4; index++)
    if (m_counter[index] != 32'hFFFF_FFFF)
      $display("counter %0d ends at %h", index, m_counter[index]);
    if (errors > 0) fail($sformatf("%0d mismatches", errors));
    passed = 1'b1;
    $finish;
  end

  // Printed after the simulator's $finish message, so that it is the last
  // line of the log.
  final if (passed) $display("TEST PASSED");

endmodule
