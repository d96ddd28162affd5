// Response queue of one core port, two message slots per bank.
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
  localparam integer COUNT_W = 2;
  localparam integer BANK_IDX_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam integer OP_W = CL2_RSP_OP_W;
  localparam integer ST_W = CL2_STATUS_W;
  localparam integer TXN_W = CL2_TXN_W;
  localparam integer CTAG_W = CL2_CTAG_W;
  localparam integer BEAT_W = CL2_BEAT_W;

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

  // CORE PORT
  output reg core_rsp_valid;
  output reg [OP_W-1:0] core_rsp_opcode;
  output reg [ST_W-1:0] core_rsp_status;
  output reg [TXN_W-1:0] core_rsp_txn;
  output reg [CTAG_W-1:0] core_rsp_ctag;
  output reg core_rsp_half;
  output reg core_rsp_last;
  output reg [BEAT_W-1:0] core_rsp_data;

  // QUEUE STATE
  reg [BANKS*COUNT_W-1:0] slot_count;
  reg [BANKS-1:0] read_ptr;
  reg [BANKS-1:0] write_ptr;
  reg [BANKS-1:0] open_msg;  // beat 1 of a data message is due
  reg [BANKS-1:0] open_slot;

  // SLOTS
  reg [NSLOT-1:0] slot_two_beat;
  reg [NSLOT-1:0] slot_beat1;
  reg [NSLOT*OP_W-1:0] slot_opcode;
  reg [NSLOT*TXN_W-1:0] slot_txn;
  reg [NSLOT*CTAG_W-1:0] slot_ctag;
  reg [NSLOT*ST_W-1:0] slot_status0;
  reg [NSLOT*ST_W-1:0] slot_status1;
  reg [NSLOT-1:0] slot_half0;
  reg [NSLOT-1:0] slot_half1;
  reg [NSLOT*BEAT_W-1:0] slot_data0;
  reg [NSLOT*BEAT_W-1:0] slot_data1;

  // DRAIN STATE
  reg [CL2_CREDIT_W-1:0] rsp_credits;
  reg second_due;
  reg [BANK_IDX_W-1:0] second_bank;
  reg [BANK_IDX_W-1:0] rr_bank;

  // PER-BANK VIEWS
  reg [BANKS-1:0] data_first;
  reg [BANKS-1:0] data_second;
  reg [BANKS-1:0] candidate;
  reg [BANKS*COUNT_W-1:0] alloc_count;
  reg [BANKS-1:0] pop;
  reg [BANKS-1:0] head_two_beat;
  reg [BANKS*OP_W-1:0] head_opcode;
  reg [BANKS*ST_W-1:0] head_status;
  reg [BANKS*TXN_W-1:0] head_txn;
  reg [BANKS*CTAG_W-1:0] head_ctag;
  reg [BANKS-1:0] head_half;
  reg [BANKS*BEAT_W-1:0] head_data;

  reg start;
  reg [BANK_IDX_W-1:0] pick;
  reg [ST_W-1:0] second_status;
  reg second_half;
  reg [BEAT_W-1:0] second_data;

  reg [BANKS-1:0] control_ptr;
  reg [BANK_IDX_W-1:0] idx;

  integer head_k;
  integer second_k;

  // ARRIVALS AND HEADS
  always @(*) begin : arrivals
    integer b;

    for (b = 0; b < BANKS; b = b + 1) begin
      head_k = b * SLOTS + read_ptr[b];
      data_first[b] = xbar_rspd_valid[b] && !open_msg[b];
      control_ptr[b] = write_ptr[b] ^ data_first[b];
      data_second[b] = xbar_rspd_valid[b] && open_msg[b];
      alloc_count[b*COUNT_W+:COUNT_W] = {1'b0, data_first[b]} + {1'b0, xbar_rspc_valid[b]};
      candidate[b] = slot_count[b*COUNT_W+:COUNT_W] != 0 || data_first[b] || xbar_rspc_valid[b];

      // An empty queue passes the arriving message straight to the output
      // register, data message first when both ports deliver together.
      if (slot_count[b*COUNT_W+:COUNT_W] != 0) begin
        head_two_beat[b]            = slot_two_beat[head_k];
        head_opcode[b*OP_W+:OP_W]   = slot_opcode[head_k*OP_W+:OP_W];
        head_status[b*ST_W+:ST_W]   = slot_status0[head_k*ST_W+:ST_W];
        head_txn[b*TXN_W+:TXN_W]    = slot_txn[head_k*TXN_W+:TXN_W];
        head_ctag[b*CTAG_W+:CTAG_W] = slot_ctag[head_k*CTAG_W+:CTAG_W];
        head_half[b]                = slot_half0[head_k];
        head_data[b*BEAT_W+:BEAT_W] = slot_data0[head_k*BEAT_W+:BEAT_W];
      end else if (data_first[b]) begin
        head_two_beat[b]            = !bank_rspd_last[b];
        head_opcode[b*OP_W+:OP_W]   = bank_rspd_opcode[b*OP_W+:OP_W];
        head_status[b*ST_W+:ST_W]   = bank_rspd_status[b*ST_W+:ST_W];
        head_txn[b*TXN_W+:TXN_W]    = bank_rspd_txn[b*TXN_W+:TXN_W];
        head_ctag[b*CTAG_W+:CTAG_W] = bank_rspd_ctag[b*CTAG_W+:CTAG_W];
        head_half[b]                = bank_rspd_half[b];
        head_data[b*BEAT_W+:BEAT_W] = bank_rspd_data[b*BEAT_W+:BEAT_W];
      end else begin
        head_two_beat[b]            = 1'b0;
        head_opcode[b*OP_W+:OP_W]   = bank_rspc_opcode[b*OP_W+:OP_W];
        head_status[b*ST_W+:ST_W]   = bank_rspc_status[b*ST_W+:ST_W];
        head_txn[b*TXN_W+:TXN_W]    = bank_rspc_txn[b*TXN_W+:TXN_W];
        head_ctag[b*CTAG_W+:CTAG_W] = bank_rspc_ctag[b*CTAG_W+:CTAG_W];
        head_half[b]                = 1'b0;
        head_data[b*BEAT_W+:BEAT_W] = {BEAT_W{1'b0}};
      end
    end
  end

  // MESSAGE START
  always @(*) begin : message_start
    integer o;

    start = link_up && !second_due && rsp_credits != {CL2_CREDIT_W{1'b0}}
        && candidate != {BANKS{1'b0}};
    pick = rr_bank;
    for (o = BANKS - 1; o >= 0; o = o - 1) begin
      idx = rr_bank + o[BANK_IDX_W-1:0];
      if (candidate[idx]) begin
        pick = idx;
      end
    end

    pop = {BANKS{1'b0}};
    if (start && !head_two_beat[pick]) begin
      pop[pick] = 1'b1;
    end
    if (second_due) begin
      pop[second_bank] = 1'b1;
    end
  end

  // SECOND BEAT
  // Beat 1 of a data message reaches the adapter the cycle after beat 0, so
  // it is either already stored or arriving now.
  always @(*) begin
    second_k = second_bank * SLOTS + read_ptr[second_bank];
    if (slot_beat1[second_k]) begin
      second_status = slot_status1[second_k*ST_W+:ST_W];
      second_half   = slot_half1[second_k];
      second_data   = slot_data1[second_k*BEAT_W+:BEAT_W];
    end else begin
      second_status = bank_rspd_status[second_bank*ST_W+:ST_W];
      second_half   = bank_rspd_half[second_bank];
      second_data   = bank_rspd_data[second_bank*BEAT_W+:BEAT_W];
    end
  end

  // QUEUE CONTROL
  always @(posedge clk or negedge rst_n) begin : queue_control
    integer b;

    if (!rst_n) begin
      slot_count    <= {(BANKS * COUNT_W) {1'b0}};
      read_ptr      <= {BANKS{1'b0}};
      write_ptr     <= {BANKS{1'b0}};
      open_msg      <= {BANKS{1'b0}};
      open_slot     <= {BANKS{1'b0}};
      slot_two_beat <= {NSLOT{1'b0}};
      slot_beat1    <= {NSLOT{1'b0}};
      adp_rsp_free  <= {BANKS{1'b0}};
    end else begin
      for (b = 0; b < BANKS; b = b + 1) begin
        slot_count[b*COUNT_W+:COUNT_W] <= slot_count[b*COUNT_W+:COUNT_W]
            + alloc_count[b*COUNT_W+:COUNT_W] - {1'b0, pop[b]};
        write_ptr[b] <= write_ptr[b] ^ alloc_count[b*COUNT_W];
        read_ptr[b] <= read_ptr[b] ^ pop[b];
        if (data_first[b]) begin
          open_msg[b] <= !bank_rspd_last[b];
          open_slot[b] <= write_ptr[b];
          slot_two_beat[b*SLOTS+write_ptr[b]] <= !bank_rspd_last[b];
          slot_beat1[b*SLOTS+write_ptr[b]] <= 1'b0;
        end else if (data_second[b]) begin
          open_msg[b] <= 1'b0;
          slot_beat1[b*SLOTS+open_slot[b]] <= 1'b1;
        end
        if (xbar_rspc_valid[b]) begin
          slot_two_beat[b*SLOTS+control_ptr[b]] <= 1'b0;
          slot_beat1[b*SLOTS+control_ptr[b]] <= 1'b0;
        end
      end
      adp_rsp_free <= pop;
    end
  end

  // SLOT PAYLOAD
  always @(posedge clk) begin : slot_write
    integer b;

    for (b = 0; b < BANKS; b = b + 1) begin
      if (data_first[b]) begin
        slot_opcode[(b*SLOTS+write_ptr[b])*OP_W+:OP_W] <= bank_rspd_opcode[b*OP_W+:OP_W];
        slot_txn[(b*SLOTS+write_ptr[b])*TXN_W+:TXN_W] <= bank_rspd_txn[b*TXN_W+:TXN_W];
        slot_ctag[(b*SLOTS+write_ptr[b])*CTAG_W+:CTAG_W] <= bank_rspd_ctag[b*CTAG_W+:CTAG_W];
        slot_status0[(b*SLOTS+write_ptr[b])*ST_W+:ST_W] <= bank_rspd_status[b*ST_W+:ST_W];
        slot_half0[b*SLOTS+write_ptr[b]] <= bank_rspd_half[b];
        slot_data0[(b*SLOTS+write_ptr[b])*BEAT_W+:BEAT_W] <= bank_rspd_data[b*BEAT_W+:BEAT_W];
      end
      if (data_second[b]) begin
        slot_status1[(b*SLOTS+open_slot[b])*ST_W+:ST_W] <= bank_rspd_status[b*ST_W+:ST_W];
        slot_half1[b*SLOTS+open_slot[b]] <= bank_rspd_half[b];
        slot_data1[(b*SLOTS+open_slot[b])*BEAT_W+:BEAT_W] <= bank_rspd_data[b*BEAT_W+:BEAT_W];
      end
      if (xbar_rspc_valid[b]) begin
        slot_opcode[(b*SLOTS+control_ptr[b])*OP_W+:OP_W] <= bank_rspc_opcode[b*OP_W+:OP_W];
        slot_txn[(b*SLOTS+control_ptr[b])*TXN_W+:TXN_W] <= bank_rspc_txn[b*TXN_W+:TXN_W];
        slot_ctag[(b*SLOTS+control_ptr[b])*CTAG_W+:CTAG_W] <= bank_rspc_ctag[b*CTAG_W+:CTAG_W];
        slot_status0[(b*SLOTS+control_ptr[b])*ST_W+:ST_W] <= bank_rspc_status[b*ST_W+:ST_W];
        slot_half0[b*SLOTS+control_ptr[b]] <= 1'b0;
      end
    end
  end

  // DRAIN CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_credits    <= {CL2_CREDIT_W{1'b0}};
      second_due     <= 1'b0;
      second_bank    <= {BANK_IDX_W{1'b0}};
      rr_bank        <= {BANK_IDX_W{1'b0}};
      core_rsp_valid <= 1'b0;
    end else begin
      if (!link_up) begin
        rsp_credits <= {CL2_CREDIT_W{1'b0}};
      end else begin
        rsp_credits <= rsp_credits + {{(CL2_CREDIT_W - 1) {1'b0}}, rsp_credit_c1}
            - {{(CL2_CREDIT_W - 1) {1'b0}}, start};
      end
      if (start) begin
        second_due  <= head_two_beat[pick];
        second_bank <= pick;
        rr_bank     <= (BANKS > 1) ? pick + 1'b1 : {BANK_IDX_W{1'b0}};
      end else begin
        second_due <= 1'b0;
      end
      core_rsp_valid <= start || second_due;
    end
  end

  // OUTPUT REGISTER
  always @(posedge clk) begin
    if (second_due) begin
      core_rsp_opcode <= slot_opcode[second_k*OP_W+:OP_W];
      core_rsp_status <= second_status;
      core_rsp_txn    <= slot_txn[second_k*TXN_W+:TXN_W];
      core_rsp_ctag   <= slot_ctag[second_k*CTAG_W+:CTAG_W];
      core_rsp_half   <= second_half;
      core_rsp_last   <= 1'b1;
      core_rsp_data   <= second_data;
    end else if (start) begin
      core_rsp_opcode <= head_opcode[pick*OP_W+:OP_W];
      core_rsp_status <= head_status[pick*ST_W+:ST_W];
      core_rsp_txn    <= head_txn[pick*TXN_W+:TXN_W];
      core_rsp_ctag   <= head_ctag[pick*CTAG_W+:CTAG_W];
      core_rsp_half   <= head_half[pick];
      core_rsp_last   <= !head_two_beat[pick];
      core_rsp_data   <= head_data[pick*BEAT_W+:BEAT_W];
    end
  end

endmodule
