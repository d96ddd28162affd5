// Response queue of one core port, message slots and WbAck slots per bank.
module cl2_rsp_queue #(
    parameter integer BANKS = 4
) (
    clk,
    rst_n,
    link_up,
    rsp_credit_c1,
    xbar_rspd_valid,
    bank_rspd_opcode,
    bank_rspd_status,
    bank_rspd_txn,
    bank_rspd_ctag,
    bank_rspd_half,
    bank_rspd_last,
    bank_rspd_data,
    xbar_rspc_valid,
    bank_rspc_opcode,
    bank_rspc_status,
    bank_rspc_txn,
    bank_rspc_ctag,
    adp_rsp_free,
    adp_wback_free,
    core_rsp_valid,
    core_rsp_opcode,
    core_rsp_status,
    core_rsp_txn,
    core_rsp_ctag,
    core_rsp_half,
    core_rsp_last,
    core_rsp_data
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, each unit uses a few
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOTS = CL2_RSP_SLOTS;
  localparam integer NSLOT = BANKS * SLOTS;
  localparam integer ROWS = SLOTS * 2;  // two beats per slot
  localparam integer PTR_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam integer ROW_W = PTR_W + 1;
  localparam integer COUNT_W = $clog2(SLOTS + 1);
  localparam [PTR_W-1:0] LAST_PTR = SLOTS[PTR_W-1:0] - 1'b1;
  localparam [31-PTR_W:0] PTR_PAD = 0;  // widens a pointer for slot indices
  localparam integer WB_SLOTS = CL2_WBACK_SLOTS;
  localparam integer NWB = BANKS * WB_SLOTS;
  localparam integer BANK_IDX_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam integer OP_W = CL2_RSP_OP_W;
  localparam integer ST_W = CL2_STATUS_W;
  localparam integer TXN_W = CL2_TXN_W;
  localparam integer CTAG_W = CL2_CTAG_W;
  localparam integer BEAT_W = CL2_BEAT_W;

  // Output sources
  localparam [1:0] OUT_IN_DATA = 2'd0;  // data input register
  localparam [1:0] OUT_IN_CTRL = 2'd1;  // control input register
  localparam [1:0] OUT_HELD = 2'd2;  // slot header copy, line data from the bank's RAM

  input wire clk;
  input wire rst_n;
  input wire link_up;
  input wire rsp_credit_c1;

  // BANK DATA PORTS
  input wire [BANKS-1:0] xbar_rspd_valid;
  input wire [BANKS*OP_W-1:0] bank_rspd_opcode;
  input wire [BANKS*ST_W-1:0] bank_rspd_status;
  input wire [BANKS*TXN_W-1:0] bank_rspd_txn;
  input wire [BANKS*CTAG_W-1:0] bank_rspd_ctag;
  input wire [BANKS-1:0] bank_rspd_half;
  input wire [BANKS-1:0] bank_rspd_last;
  input wire [BANKS*BEAT_W-1:0] bank_rspd_data;

  // BANK CONTROL PORTS
  input wire [BANKS-1:0] xbar_rspc_valid;
  input wire [BANKS*OP_W-1:0] bank_rspc_opcode;
  input wire [BANKS*ST_W-1:0] bank_rspc_status;
  input wire [BANKS*TXN_W-1:0] bank_rspc_txn;
  input wire [BANKS*CTAG_W-1:0] bank_rspc_ctag;
  output reg [BANKS-1:0] adp_rsp_free;
  output reg [BANKS-1:0] adp_wback_free;

  // CORE PORT
  output reg core_rsp_valid;
  output reg [OP_W-1:0] core_rsp_opcode;
  output reg [ST_W-1:0] core_rsp_status;
  output reg [TXN_W-1:0] core_rsp_txn;
  output reg [CTAG_W-1:0] core_rsp_ctag;
  output reg core_rsp_half;
  output reg core_rsp_last;
  output reg [BEAT_W-1:0] core_rsp_data;

  // INPUT REGISTERS
  reg [BANKS*OP_W-1:0] in_data_opcode;
  reg [BANKS*ST_W-1:0] in_data_status;
  reg [BANKS*TXN_W-1:0] in_data_txn;
  reg [BANKS*CTAG_W-1:0] in_data_ctag;
  reg [BANKS-1:0] in_data_half;
  reg [BANKS-1:0] in_data_last;
  reg [BANKS*BEAT_W-1:0] in_data_beat;
  reg [BANKS*OP_W-1:0] in_ctrl_opcode;
  reg [BANKS*ST_W-1:0] in_ctrl_status;
  reg [BANKS*TXN_W-1:0] in_ctrl_txn;
  reg [BANKS*CTAG_W-1:0] in_ctrl_ctag;

  // QUEUE STATE
  reg [BANKS*COUNT_W-1:0] slot_count;
  reg [PTR_W-1:0] read_ptr[0:BANKS-1];
  reg [PTR_W-1:0] write_ptr[0:BANKS-1];
  reg [BANKS-1:0] open_msg;  // beat 1 of a data message is due
  reg [PTR_W-1:0] open_slot[0:BANKS-1];
  reg [BANKS-1:0] prefetched;  // the RAM read register holds beat 0 of the head next cycle

  // SLOT HEADERS
  reg [NSLOT-1:0] slot_data;  // data message, its beats are in the RAM
  reg [NSLOT-1:0] slot_two_beat;
  reg [NSLOT-1:0] slot_row0;  // beat 0 can be read from the RAM
  reg [NSLOT*OP_W-1:0] slot_opcode;
  reg [NSLOT*TXN_W-1:0] slot_txn;
  reg [NSLOT*CTAG_W-1:0] slot_ctag;
  reg [NSLOT*ST_W-1:0] slot_status0;
  reg [NSLOT*ST_W-1:0] slot_status1;
  reg [NSLOT-1:0] slot_half0;
  reg [NSLOT-1:0] slot_half1;

  // WBACK SLOTS
  reg [BANKS*2-1:0] wback_count;
  reg [BANKS-1:0] wback_read_ptr;
  reg [BANKS-1:0] wback_write_ptr;
  reg [NWB*TXN_W-1:0] wback_txn;
  reg [BANKS-1:0] wback_turn;  // the WbAck goes first when the bank has both heads

  // DRAIN STATE
  reg [CL2_CREDIT_W-1:0] rsp_credits;
  reg second_due;
  reg second_held;
  reg [BANK_IDX_W-1:0] second_bank;
  reg [BANK_IDX_W-1:0] rr_bank;
  reg [1:0] out_source;
  reg [BANK_IDX_W-1:0] out_bank;
  reg out_has_data;
  reg [OP_W-1:0] held_opcode;
  reg [ST_W-1:0] held_status;
  reg [TXN_W-1:0] held_txn;
  reg [CTAG_W-1:0] held_ctag;
  reg held_half;
  reg held_last;

  // PER-BANK VIEWS
  reg [BANKS-1:0] data_first;
  reg [BANKS-1:0] data_second;
  reg [PTR_W-1:0] control_ptr[0:BANKS-1];
  reg [BANKS-1:0] stored;
  reg [BANKS-1:0] candidate;
  reg [BANKS-1:0] wback_in;
  reg [BANKS-1:0] slot_ctrl_in;
  reg [BANKS-1:0] wback_candidate;
  reg [BANKS-1:0] any_candidate;
  reg [BANKS-1:0] wback_pop;
  reg pick_wback;
  reg [BANKS-1:0] head_two_beat;
  reg [BANKS*COUNT_W-1:0] alloc_count;
  reg [BANKS*COUNT_W-1:0] count_next;
  reg [PTR_W-1:0] read_ptr_next[0:BANKS-1];
  reg [PTR_W-1:0] write_step1[0:BANKS-1];
  reg [PTR_W-1:0] write_step2[0:BANKS-1];
  reg [PTR_W-1:0] read_step[0:BANKS-1];
  reg [BANKS-1:0] pop;
  reg [BANKS-1:0] read_beat1;
  reg [BANKS-1:0] prefetch_next;
  reg [BANKS*ROW_W-1:0] ram_raddr;
  reg [BANKS*ROW_W-1:0] ram_waddr;
  reg [BANKS-1:0] ram_re;
  reg [BANKS-1:0] ram_we;
  wire [BANKS*BEAT_W-1:0] ram_rdata;

  reg start;
  reg [BANK_IDX_W-1:0] pick;
  reg [BANK_IDX_W-1:0] idx;

  /* verilator lint_off UNUSEDSIGNAL */  // an index, only its low bits are used
  integer head_k;
  integer pick_k;
  integer second_k;
  /* verilator lint_on UNUSEDSIGNAL */


  // POINTER STEPS
  always @(*) begin : pointer_steps
    integer b;

    for (b = 0; b < BANKS; b = b + 1) begin
      write_step1[b] = (write_ptr[b] == LAST_PTR) ? {PTR_W{1'b0}} : write_ptr[b] + 1'b1;
      write_step2[b] = (write_step1[b] == LAST_PTR) ? {PTR_W{1'b0}} : write_step1[b] + 1'b1;
      read_step[b]   = (read_ptr[b] == LAST_PTR) ? {PTR_W{1'b0}} : read_ptr[b] + 1'b1;
    end
  end

  // ARRIVALS AND HEADS
  always @(*) begin : arrivals
    integer b;

    for (b = 0; b < BANKS; b = b + 1) begin
      head_k = b * SLOTS + {PTR_PAD, read_ptr[b]};
      data_first[b] = xbar_rspd_valid[b] && !open_msg[b];
      data_second[b] = xbar_rspd_valid[b] && open_msg[b];
      wback_in[b] = xbar_rspc_valid[b] && (bank_rspc_opcode[b*OP_W+:OP_W] == CL2_RSP_WB_ACK);
      slot_ctrl_in[b] = xbar_rspc_valid[b] && !wback_in[b];
      control_ptr[b] = data_first[b] ? write_step1[b] : write_ptr[b];
      alloc_count[b*COUNT_W+:COUNT_W] = {1'b0, data_first[b]} + {1'b0, slot_ctrl_in[b]};
      stored[b] = slot_count[b*COUNT_W+:COUNT_W] != 0;
      wback_candidate[b] = wback_count[b*2+:2] != 2'd0;

      // A stored data message can start once beat 0 is in the RAM read
      // register. An arrival at an empty queue starts from the input
      // register, data message first when both ports deliver together.
      if (stored[b]) begin
        candidate[b]     = !slot_data[head_k] || prefetched[b];
        head_two_beat[b] = slot_two_beat[head_k];
      end else begin
        candidate[b]     = data_first[b] || slot_ctrl_in[b];
        head_two_beat[b] = data_first[b] && !bank_rspd_last[b];
      end
      any_candidate[b] = candidate[b] || wback_candidate[b];
    end
  end

  // MESSAGE START
  always @(*) begin : message_start
    integer o;

    // A returned credit is used in the cycle it leaves the input register,
    // not a cycle later from the counter, because with few L1 credits the
    // length of the credit loop limits the core port.
    start = link_up && !second_due && (rsp_credits != {CL2_CREDIT_W{1'b0}} || rsp_credit_c1)
        && any_candidate != {BANKS{1'b0}};
    pick = rr_bank;
    for (o = BANKS - 1; o >= 0; o = o - 1) begin
      idx = rr_bank + o[BANK_IDX_W-1:0];
      if (any_candidate[idx]) begin
        pick = idx;
      end
    end
    pick_k = pick * SLOTS + {PTR_PAD, read_ptr[pick]};
    second_k = second_bank * SLOTS + {PTR_PAD, read_ptr[second_bank]};
    pick_wback = wback_candidate[pick] && (!candidate[pick] || wback_turn[pick]);

    pop = {BANKS{1'b0}};
    wback_pop = {BANKS{1'b0}};
    if (start && pick_wback) begin
      wback_pop[pick] = 1'b1;
    end
    if (start && !pick_wback && !head_two_beat[pick]) begin
      pop[pick] = 1'b1;
    end
    if (second_due) begin
      pop[second_bank] = 1'b1;
    end
  end

  // RAM READS
  // Every RAM reads the row needed two cycles on: beat 1 of a head that
  // starts now, otherwise beat 0 of the head after this cycle's pops.
  always @(*) begin : ram_reads
    integer b;

    for (b = 0; b < BANKS; b = b + 1) begin
      count_next[b*COUNT_W+:COUNT_W] = slot_count[b*COUNT_W+:COUNT_W]
          + alloc_count[b*COUNT_W+:COUNT_W] - {1'b0, pop[b]};
      read_ptr_next[b] = pop[b] ? read_step[b] : read_ptr[b];
      read_beat1[b] = start && !pick_wback && pick == b[BANK_IDX_W-1:0] && stored[b] &&
          head_two_beat[b];
      if (read_beat1[b]) begin
        ram_raddr[b*ROW_W+:ROW_W] = {read_ptr[b], 1'b1};
      end else begin
        ram_raddr[b*ROW_W+:ROW_W] = {read_ptr_next[b], 1'b0};
      end
      // The enable leaves out this cycle's pops, which come from the late
      // start decision, so the RAM also reads when the last message leaves.
      // Such a read is never used. A read pointer past the last slot is
      // reachable only from its state before reset, and its reads are dropped.
      ram_re[b] = (stored[b] || alloc_count[b*COUNT_W+:COUNT_W] != 0) &&
          (read_ptr[b] <= LAST_PTR);

      // slot_row0 is set the cycle after the write is issued, which is the
      // first cycle a read of the row returns the new beat.
      prefetch_next[b] = !read_beat1[b] && count_next[b*COUNT_W+:COUNT_W] != 0
          && slot_row0[b*SLOTS+{PTR_PAD, read_ptr_next[b]}];
      ram_waddr[b*ROW_W+:ROW_W] = data_first[b] ? {write_ptr[b], 1'b0} : {open_slot[b], 1'b1};
      ram_we[b] = xbar_rspd_valid[b] && (ram_waddr[b*ROW_W+:ROW_W] < ROWS[ROW_W-1:0]);
    end
  end

  // LINE DATA
  genvar gb;
  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_ram
      cl2_ram_1r1w #(
          .DEPTH(ROWS),
          .WIDTH(BEAT_W)
      ) u_ram (
          .clk  (clk),
          .re   (ram_re[gb]),
          .raddr(ram_raddr[gb*ROW_W+:ROW_W]),
          .rdata(ram_rdata[gb*BEAT_W+:BEAT_W]),
          .we   (ram_we[gb]),
          .waddr(ram_waddr[gb*ROW_W+:ROW_W]),
          .wdata(bank_rspd_data[gb*BEAT_W+:BEAT_W])
      );
    end
  endgenerate

  // QUEUE CONTROL
  always @(posedge clk or negedge rst_n) begin : queue_control
    integer b;

    if (!rst_n) begin
      slot_count <= {(BANKS * COUNT_W) {1'b0}};
      open_msg   <= {BANKS{1'b0}};
      for (b = 0; b < BANKS; b = b + 1) begin
        read_ptr[b]  <= {PTR_W{1'b0}};
        write_ptr[b] <= {PTR_W{1'b0}};
        open_slot[b] <= {PTR_W{1'b0}};
      end
      prefetched    <= {BANKS{1'b0}};
      slot_data     <= {NSLOT{1'b0}};
      slot_two_beat <= {NSLOT{1'b0}};
      slot_row0     <= {NSLOT{1'b0}};
      adp_rsp_free  <= {BANKS{1'b0}};
    end else begin
      slot_count <= count_next;
      prefetched <= prefetch_next;
      for (b = 0; b < BANKS; b = b + 1) begin
        if (alloc_count[b*COUNT_W+:COUNT_W] == 2) begin
          write_ptr[b] <= write_step2[b];
        end else if (alloc_count[b*COUNT_W+:COUNT_W] == 1) begin
          write_ptr[b] <= write_step1[b];
        end
        if (data_first[b]) begin
          open_msg[b] <= !bank_rspd_last[b];
          open_slot[b] <= write_ptr[b];
          slot_data[b*SLOTS+{PTR_PAD, write_ptr[b]}] <= 1'b1;
          slot_two_beat[b*SLOTS+{PTR_PAD, write_ptr[b]}] <= !bank_rspd_last[b];
          slot_row0[b*SLOTS+{PTR_PAD, write_ptr[b]}] <= 1'b1;
        end else if (data_second[b]) begin
          open_msg[b] <= 1'b0;
        end
        if (slot_ctrl_in[b]) begin
          slot_data[b*SLOTS+{PTR_PAD, control_ptr[b]}] <= 1'b0;
          slot_two_beat[b*SLOTS+{PTR_PAD, control_ptr[b]}] <= 1'b0;
          slot_row0[b*SLOTS+{PTR_PAD, control_ptr[b]}] <= 1'b0;
        end

        // A message that passes straight through is popped in the cycle it
        // is written, so the clear comes last.
        if (pop[b]) begin
          slot_row0[b*SLOTS+{PTR_PAD, read_ptr[b]}] <= 1'b0;
        end
        read_ptr[b] <= read_ptr_next[b];
      end
      adp_rsp_free <= pop;
    end
  end

  // WBACK QUEUE CONTROL
  always @(posedge clk or negedge rst_n) begin : wback_control
    integer b;

    if (!rst_n) begin
      wback_count     <= {(BANKS * 2) {1'b0}};
      wback_read_ptr  <= {BANKS{1'b0}};
      wback_write_ptr <= {BANKS{1'b0}};
      wback_turn      <= {BANKS{1'b0}};
      adp_wback_free  <= {BANKS{1'b0}};
    end else begin
      for (b = 0; b < BANKS; b = b + 1) begin
        wback_count[b*2+:2] <= wback_count[b*2+:2] + {1'b0, wback_in[b]} - {1'b0, wback_pop[b]};
        wback_write_ptr[b]  <= wback_write_ptr[b] ^ wback_in[b];
        wback_read_ptr[b]   <= wback_read_ptr[b] ^ wback_pop[b];
        if (start && (pick == b[BANK_IDX_W-1:0])) begin
          wback_turn[b] <= !pick_wback;
        end
      end
      adp_wback_free <= wback_pop;
    end
  end

  // SLOT HEADER PAYLOAD
  always @(posedge clk) begin : slot_write
    integer b;

    for (b = 0; b < BANKS; b = b + 1) begin
      if (data_first[b]) begin
        slot_opcode[(b*SLOTS+{PTR_PAD, write_ptr[b]})*OP_W+:OP_W] <= bank_rspd_opcode[b*OP_W+:OP_W];
        slot_txn[(b*SLOTS+{PTR_PAD, write_ptr[b]})*TXN_W+:TXN_W] <= bank_rspd_txn[b*TXN_W+:TXN_W];
        slot_ctag[(b*SLOTS+{PTR_PAD, write_ptr[b]})*CTAG_W+:CTAG_W] <= bank_rspd_ctag[b*CTAG_W+:CTAG_W];
        slot_status0[(b*SLOTS+{PTR_PAD, write_ptr[b]})*ST_W+:ST_W] <= bank_rspd_status[b*ST_W+:ST_W];
        slot_half0[b*SLOTS+{PTR_PAD, write_ptr[b]}] <= bank_rspd_half[b];
      end
      if (data_second[b]) begin
        slot_status1[(b*SLOTS+{PTR_PAD, open_slot[b]})*ST_W+:ST_W] <= bank_rspd_status[b*ST_W+:ST_W];
        slot_half1[b*SLOTS+{PTR_PAD, open_slot[b]}] <= bank_rspd_half[b];
      end
      if (slot_ctrl_in[b]) begin
        slot_opcode[(b*SLOTS+{PTR_PAD, control_ptr[b]})*OP_W+:OP_W] <= bank_rspc_opcode[b*OP_W+:OP_W];
        slot_txn[(b*SLOTS+{PTR_PAD, control_ptr[b]})*TXN_W+:TXN_W] <= bank_rspc_txn[b*TXN_W+:TXN_W];
        slot_ctag[(b*SLOTS+{PTR_PAD, control_ptr[b]})*CTAG_W+:CTAG_W] <= bank_rspc_ctag[b*CTAG_W+:CTAG_W];
        slot_status0[(b*SLOTS+{PTR_PAD, control_ptr[b]})*ST_W+:ST_W] <= bank_rspc_status[b*ST_W+:ST_W];
        slot_half0[b*SLOTS+{PTR_PAD, control_ptr[b]}] <= 1'b0;
      end
      if (wback_in[b]) begin
        wback_txn[(b*WB_SLOTS+wback_write_ptr[b])*TXN_W+:TXN_W] <= bank_rspc_txn[b*TXN_W+:TXN_W];
      end
    end
  end

  // INPUT PAYLOAD
  always @(posedge clk) begin : input_registers
    integer b;

    for (b = 0; b < BANKS; b = b + 1) begin
      if (xbar_rspd_valid[b]) begin
        in_data_opcode[b*OP_W+:OP_W]   <= bank_rspd_opcode[b*OP_W+:OP_W];
        in_data_status[b*ST_W+:ST_W]   <= bank_rspd_status[b*ST_W+:ST_W];
        in_data_txn[b*TXN_W+:TXN_W]    <= bank_rspd_txn[b*TXN_W+:TXN_W];
        in_data_ctag[b*CTAG_W+:CTAG_W] <= bank_rspd_ctag[b*CTAG_W+:CTAG_W];
        in_data_half[b]                <= bank_rspd_half[b];
        in_data_last[b]                <= bank_rspd_last[b];
        in_data_beat[b*BEAT_W+:BEAT_W] <= bank_rspd_data[b*BEAT_W+:BEAT_W];
      end
      if (xbar_rspc_valid[b]) begin
        in_ctrl_opcode[b*OP_W+:OP_W]   <= bank_rspc_opcode[b*OP_W+:OP_W];
        in_ctrl_status[b*ST_W+:ST_W]   <= bank_rspc_status[b*ST_W+:ST_W];
        in_ctrl_txn[b*TXN_W+:TXN_W]    <= bank_rspc_txn[b*TXN_W+:TXN_W];
        in_ctrl_ctag[b*CTAG_W+:CTAG_W] <= bank_rspc_ctag[b*CTAG_W+:CTAG_W];
      end
    end
  end

  // DRAIN CONTROL
  // The beat for the core is chosen a cycle ahead and only its source is
  // registered. The core port is driven from the input registers or the RAM
  // read register through one registered-select mux.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_credits    <= {CL2_CREDIT_W{1'b0}};
      second_due     <= 1'b0;
      second_held    <= 1'b0;
      second_bank    <= {BANK_IDX_W{1'b0}};
      rr_bank        <= {BANK_IDX_W{1'b0}};
      core_rsp_valid <= 1'b0;
      out_source     <= OUT_IN_DATA;
      out_bank       <= {BANK_IDX_W{1'b0}};
      out_has_data   <= 1'b0;
    end else begin
      if (!link_up) begin
        rsp_credits <= {CL2_CREDIT_W{1'b0}};
      end else begin
        rsp_credits <= rsp_credits + {{(CL2_CREDIT_W - 1) {1'b0}}, rsp_credit_c1}
            - {{(CL2_CREDIT_W - 1) {1'b0}}, start};
      end
      if (start) begin
        second_due  <= !pick_wback && head_two_beat[pick];
        second_held <= stored[pick];
        second_bank <= pick;
        rr_bank     <= (BANKS > 1) ? pick + 1'b1 : {BANK_IDX_W{1'b0}};
      end else begin
        second_due <= 1'b0;
      end
      core_rsp_valid <= start || second_due;
      if (second_due) begin
        out_source   <= second_held ? OUT_HELD : OUT_IN_DATA;
        out_bank     <= second_bank;
        out_has_data <= 1'b1;
      end else if (start && pick_wback) begin
        out_source   <= OUT_HELD;
        out_bank     <= pick;
        out_has_data <= 1'b0;
      end else if (start) begin
        out_source <= stored[pick] ? OUT_HELD : data_first[pick] ? OUT_IN_DATA : OUT_IN_CTRL;
        out_bank <= pick;
        out_has_data <= stored[pick] ? slot_data[pick_k] : data_first[pick];
      end
    end
  end

  // HELD HEADER
  always @(posedge clk) begin
    if (second_due) begin
      held_opcode <= slot_opcode[second_k*OP_W+:OP_W];
      held_status <= slot_status1[second_k*ST_W+:ST_W];
      held_txn    <= slot_txn[second_k*TXN_W+:TXN_W];
      held_ctag   <= slot_ctag[second_k*CTAG_W+:CTAG_W];
      held_half   <= slot_half1[second_k];
      held_last   <= 1'b1;
    end else if (start && pick_wback) begin
      held_opcode <= CL2_RSP_WB_ACK;
      held_status <= CL2_STATUS_OKAY;
      held_txn    <= wback_txn[(pick*WB_SLOTS+wback_read_ptr[pick])*TXN_W+:TXN_W];
      held_ctag   <= {CTAG_W{1'b0}};
      held_half   <= 1'b0;
      held_last   <= 1'b1;
    end else if (start) begin
      held_opcode <= slot_opcode[pick_k*OP_W+:OP_W];
      held_status <= slot_status0[pick_k*ST_W+:ST_W];
      held_txn    <= slot_txn[pick_k*TXN_W+:TXN_W];
      held_ctag   <= slot_ctag[pick_k*CTAG_W+:CTAG_W];
      held_half   <= slot_half0[pick_k];
      held_last   <= !slot_two_beat[pick_k];
    end
  end

  // CORE PORT MUX
  always @(*) begin
    case (out_source)
      OUT_IN_DATA: begin
        core_rsp_opcode = in_data_opcode[out_bank*OP_W+:OP_W];
        core_rsp_status = in_data_status[out_bank*ST_W+:ST_W];
        core_rsp_txn    = in_data_txn[out_bank*TXN_W+:TXN_W];
        core_rsp_ctag   = in_data_ctag[out_bank*CTAG_W+:CTAG_W];
        core_rsp_half   = in_data_half[out_bank];
        core_rsp_last   = in_data_last[out_bank];
      end
      OUT_IN_CTRL: begin
        core_rsp_opcode = in_ctrl_opcode[out_bank*OP_W+:OP_W];
        core_rsp_status = in_ctrl_status[out_bank*ST_W+:ST_W];
        core_rsp_txn    = in_ctrl_txn[out_bank*TXN_W+:TXN_W];
        core_rsp_ctag   = in_ctrl_ctag[out_bank*CTAG_W+:CTAG_W];
        core_rsp_half   = 1'b0;
        core_rsp_last   = 1'b1;
      end
      default: begin
        core_rsp_opcode = held_opcode;
        core_rsp_status = held_status;
        core_rsp_txn    = held_txn;
        core_rsp_ctag   = held_ctag;
        core_rsp_half   = held_half;
        core_rsp_last   = held_last;
      end
    endcase
    if (!out_has_data) begin
      core_rsp_data = {BEAT_W{1'b0}};
    end else if (out_source == OUT_HELD) begin
      core_rsp_data = ram_rdata[out_bank*BEAT_W+:BEAT_W];
    end else begin
      core_rsp_data = in_data_beat[out_bank*BEAT_W+:BEAT_W];
    end
  end

endmodule
