// Writeback slots, two SRSP messages with their data per core.
module cl2_wbslot #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512
) (
    clk,
    rst_n,
    init_done,
    bank_srsp_ready,
    xbar_srsp_valid,
    xbar_srsp_core,
    xbar_srsp_opcode,
    xbar_srsp_addr,
    xbar_srsp_stag,
    xbar_srsp_txn,
    xbar_srsp_last,
    xbar_srsp_data,
    wb_want,
    wb_need_ack,
    pipe_wback_held,
    arb_next_slot_v,
    arb_next_slot,
    arb_pick_slot,
    xbar_req_valid,
    arb_pick_valid,
    arb_pick_srsp,
    wb_rd_opcode,
    wb_rd_line,
    wb_rd_stag,
    wb_rd_txn,
    pipe_p3_slot,
    pipe_p4_slot,
    pipe_p4_srsp_done,
    pipe_p4_srsp_retry,
    wb_p4_data
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  /* verilator lint_off UNUSEDSIGNAL */  // the bank hash ignores bank bits above the bank count
  `include "cl2_defs.vh"
  `include "cl2_geom.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire init_done;

  // SRSP IN
  output wire [CL2_NCORE-1:0] bank_srsp_ready;
  input wire xbar_srsp_valid;
  input wire [CL2_CORE_W-1:0] xbar_srsp_core;
  input wire [CL2_SRSP_OP_W-1:0] xbar_srsp_opcode;
  input wire [CL2_LA_W-1:0] xbar_srsp_addr;
  input wire [CL2_STAG_W-1:0] xbar_srsp_stag;
  input wire [CL2_TXN_W-1:0] xbar_srsp_txn;
  input wire xbar_srsp_last;
  input wire [CL2_BEAT_W-1:0] xbar_srsp_data;

  // WORK OFFERED TO THE ARBITER
  output wire [CL2_NCORE-1:0] wb_want;
  output wire [CL2_NCORE-1:0] wb_need_ack;
  input wire [CL2_NCORE-1:0] pipe_wback_held;
  input wire arb_next_slot_v;
  input wire [CL2_CORE_W-1:0] arb_next_slot;

  // P0 READ
  input wire [CL2_CORE_W-1:0] arb_pick_slot;
  input wire xbar_req_valid;
  input wire arb_pick_valid;
  input wire arb_pick_srsp;
  output wire [CL2_SRSP_OP_W-1:0] wb_rd_opcode;
  output wire [CL2_LA_W-1:0] wb_rd_line;
  output wire [CL2_STAG_W-1:0] wb_rd_stag;
  output wire [CL2_TXN_W-1:0] wb_rd_txn;

  // P3 AND P4
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CL2_CORE_W-1:0] pipe_p3_slot;  // for the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CL2_CORE_W-1:0] pipe_p4_slot;
  input wire pipe_p4_srsp_done;
  input wire pipe_p4_srsp_retry;
  output wire [CL2_LINE_W-1:0] wb_p4_data;  // the message at P4

  // SLOT STATE
  // Each core has two slots, used in turn. The head slot is the only one
  // offered and the only one in the pipeline, so messages of a core are
  // decided in arrival order, and the other slot can take the next message
  // while the head waits or is in the pipeline.
  localparam integer DEPTH = 2;
  localparam integer NSLOT = CL2_NCORE * DEPTH;
  localparam integer SLOT_W = CL2_CORE_W + 1;

  reg [NSLOT-1:0] busy_q;
  reg [NSLOT-1:0] full_q;
  reg [CL2_NCORE-1:0] head_q;
  reg [CL2_NCORE-1:0] tail_q;
  reg [CL2_NCORE-1:0] inpipe_q;
  reg [CL2_NCORE-1:0] ready_q;

  wire [SLOT_W-1:0] in_slot = {xbar_srsp_core, tail_q[xbar_srsp_core]};
  wire [SLOT_W-1:0] done_slot = {pipe_p4_slot, head_q[pipe_p4_slot]};
  wire [NSLOT-1:0] in_bit = xbar_srsp_valid ?
      ({{(NSLOT - 1) {1'b0}}, 1'b1} << in_slot) : {NSLOT{1'b0}};
  wire [NSLOT-1:0] done_bit = pipe_p4_srsp_done ?
      ({{(NSLOT - 1) {1'b0}}, 1'b1} << done_slot) : {NSLOT{1'b0}};
  wire [CL2_NCORE-1:0] done_core = pipe_p4_srsp_done ?
      ({{(CL2_NCORE - 1) {1'b0}}, 1'b1} << pipe_p4_slot) : {CL2_NCORE{1'b0}};
  wire [CL2_NCORE-1:0] retry_core = pipe_p4_srsp_retry ?
      ({{(CL2_NCORE - 1) {1'b0}}, 1'b1} << pipe_p4_slot) : {CL2_NCORE{1'b0}};
  wire [CL2_NCORE-1:0] pick_core = arb_next_slot_v ?
      ({{(CL2_NCORE - 1) {1'b0}}, 1'b1} << arb_next_slot) : {CL2_NCORE{1'b0}};
  wire [CL2_NCORE-1:0] last_core = (xbar_srsp_valid && xbar_srsp_last) ?
      ({{(CL2_NCORE - 1) {1'b0}}, 1'b1} << xbar_srsp_core) : {CL2_NCORE{1'b0}};
  wire [NSLOT-1:0] last_bit = xbar_srsp_last ? in_bit : {NSLOT{1'b0}};
  wire [NSLOT-1:0] busy_next = (busy_q | in_bit) & ~done_bit;
  reg [CL2_NCORE-1:0] room_next;  // a slot of the core is free after this cycle
  reg [CL2_NCORE-1:0] head_full;

  always @(*) begin : slot_views
    integer c;

    for (c = 0; c < CL2_NCORE; c = c + 1) begin
      room_next[c] = !(busy_next[c*DEPTH] && busy_next[c*DEPTH+1]);
      head_full[c] = full_q[c*DEPTH+head_q[c]];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q   <= {NSLOT{1'b0}};
      full_q   <= {NSLOT{1'b0}};
      head_q   <= {CL2_NCORE{1'b0}};
      tail_q   <= {CL2_NCORE{1'b0}};
      inpipe_q <= {CL2_NCORE{1'b0}};
      ready_q  <= {CL2_NCORE{1'b0}};
    end else begin
      busy_q   <= busy_next;
      full_q   <= (full_q | last_bit) & ~done_bit;
      head_q   <= head_q ^ done_core;
      tail_q   <= tail_q ^ last_core;
      inpipe_q <= (inpipe_q | pick_core) & ~done_core & ~retry_core;
      ready_q  <= init_done ? room_next : {CL2_NCORE{1'b0}};
    end
  end

  // PAYLOAD
  // Each core keeps the payload of its head slot and of its other slot in
  // flops, so a read needs only the core select. When the head message
  // leaves at P4 the other slot's payload, or the beat landing there in the
  // same cycle, becomes the head's. No beat lands in a head slot that is in
  // the pipeline.
  localparam integer PAY_W = CL2_SRSP_OP_W + CL2_LA_W + CL2_STAG_W + CL2_TXN_W;

  wire [PAY_W-1:0] in_pay = {xbar_srsp_opcode, xbar_srsp_addr, xbar_srsp_stag, xbar_srsp_txn};
  reg [PAY_W-1:0] head_pay_q[0:CL2_NCORE-1];
  reg [PAY_W-1:0] other_pay_q[0:CL2_NCORE-1];
  wire [CL2_NCORE-1:0] beat_head;
  wire [CL2_NCORE-1:0] beat_other;

  genvar g;
  generate
    for (g = 0; g < CL2_NCORE; g = g + 1) begin : g_payload
      wire beat_core = xbar_srsp_valid && (xbar_srsp_core == g);

      assign beat_head[g]  = beat_core && (tail_q[g] == head_q[g]);
      assign beat_other[g] = beat_core && (tail_q[g] != head_q[g]);

      always @(posedge clk) begin
        if (done_core[g]) begin
          head_pay_q[g] <= beat_other[g] ? in_pay : other_pay_q[g];
        end else if (beat_head[g]) begin
          head_pay_q[g] <= in_pay;
        end
        if (beat_other[g]) begin
          other_pay_q[g] <= in_pay;
        end
      end
    end
  endgenerate

  // The first data beat is half 0, the last beat of a data message half 1.
  wire first_beat = !xbar_srsp_last;

  // WORK OFFERED
  // While a WbAck of the core is held, its next message may be the snoop
  // response that releases it, so every message then takes a response slot.
  generate
    for (g = 0; g < CL2_NCORE; g = g + 1) begin : g_need
      wire [CL2_SRSP_OP_W-1:0] head_opcode = head_pay_q[g][PAY_W-1-:CL2_SRSP_OP_W];

      assign wb_need_ack[g] = (head_opcode == CL2_SRSP_WRITEBACK) ||
          (head_opcode == CL2_SRSP_EVICT) || pipe_wback_held[g];
    end
  endgenerate

  // A message is not offered in a cycle whose P0 is empty right behind a
  // request at P0. The arbiter gives waiting non-read work the next cycle
  // when P0 holds no non-read operation, and here that cycle is a read
  // window. Held one cycle, the message goes in the non-read cycle behind
  // the next request instead, or in the cycle after when none comes.
  //
  // The crossbar never grants in the cycle right after a request at P0, so
  // P0 holds no request whenever req_p0_q is set and xbar_req_valid is left
  // out here. It would otherwise reach bank_req_open and the slot counters
  // through wb_want.
  reg  req_p0_q;  // a crossbar request was at P0 in the cycle before
  wire offer_hold = req_p0_q && !arb_pick_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_p0_q <= 1'b0;
    end else begin
      req_p0_q <= xbar_req_valid;
    end
  end

  assign wb_want         = offer_hold ? {CL2_NCORE{1'b0}} : (head_full & ~inpipe_q);
  assign bank_srsp_ready = ready_q;

  // READS
  assign {wb_rd_opcode, wb_rd_line, wb_rd_stag, wb_rd_txn} = head_pay_q[arb_pick_slot];

  // LINE DATA
  // Each half of the line has its own RAM, written by its beat. A picked
  // message stays in its slot until P4, so its line is read from the slot
  // of P2 and arrives at P4 in the RAM read registers. The slot of P2 is
  // tracked here from the arbiter pick, because the pipeline carries it as
  // its source only from P3 on. A new request takes P0 from the arbiter
  // pick, as in the pipeline. The head of a core in the pipeline does not
  // move before its P4, so it names the row at P2.
  reg [1:0] pick_v_q;  // an SRSP message at P1 and P2
  reg [CL2_CORE_W-1:0] slot_p1_q;
  reg [CL2_CORE_W-1:0] slot_p2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_v_q <= 2'b00;
    end else begin
      pick_v_q <= {pick_v_q[0], arb_pick_valid && arb_pick_srsp && !xbar_req_valid};
    end
  end

  always @(posedge clk) begin
    slot_p1_q <= arb_pick_slot;
    slot_p2_q <= slot_p1_q;
  end

  wire [SLOT_W-1:0] read_row = {slot_p2_q, head_q[slot_p2_q]};
  wire [CL2_BEAT_W-1:0] half0_rdata;
  wire [CL2_BEAT_W-1:0] half1_rdata;

  cl2_ram_1r1w #(
      .DEPTH(NSLOT),
      .WIDTH(CL2_BEAT_W)
  ) u_half0 (
      .clk  (clk),
      .re   (pick_v_q[1]),
      .raddr(read_row),
      .rdata(half0_rdata),
      .we   (xbar_srsp_valid && first_beat),
      .waddr(in_slot),
      .wdata(xbar_srsp_data)
  );

  cl2_ram_1r1w #(
      .DEPTH(NSLOT),
      .WIDTH(CL2_BEAT_W)
  ) u_half1 (
      .clk  (clk),
      .re   (pick_v_q[1]),
      .raddr(read_row),
      .rdata(half1_rdata),
      .we   (xbar_srsp_valid && !first_beat),
      .waddr(in_slot),
      .wdata(xbar_srsp_data)
  );

  assign wb_p4_data = {half1_rdata, half0_rdata};

endmodule
