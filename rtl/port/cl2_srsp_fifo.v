// Snoop response and writeback FIFO of one core port, two messages deep.
module cl2_srsp_fifo #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512
) (
    clk,
    rst_n,
    snp_sent,
    snp_sent_stag,
    snp_sent_line,
    srsp_valid_c1,
    srsp_opcode_c1,
    srsp_addr_c1,
    srsp_stag_c1,
    srsp_txn_c1,
    srsp_last_c1,
    srsp_beat_valid,
    srsp_beat_data,
    adp_srsp_valid,
    adp_srsp_bank,
    adp_srsp_opcode,
    adp_srsp_addr,
    adp_srsp_stag,
    adp_srsp_txn,
    adp_srsp_last,
    adp_srsp_data,
    xbar_srsp_take,
    srsp_release
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, each unit uses a few
  /* verilator lint_off UNUSEDSIGNAL */  // hash helpers read only some address bits
  `include "cl2_defs.vh"
  `include "cl2_geom.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DEPTH = CL2_SRSP_CREDITS;
  localparam integer OP_W = CL2_SRSP_OP_W;
  localparam integer LA_W = CL2_LA_W;
  localparam integer STAG_W = CL2_STAG_W;
  localparam integer TXN_W = CL2_TXN_W;
  localparam integer BEAT_W = CL2_BEAT_W;
  localparam integer BANK_ID_W = CL2_BANK_ID_W;
  localparam integer IDX_W = CL2_STAG_IDX_W;
  localparam integer LAST_BANK_INT = BANKS - 1;
  localparam [BANK_ID_W:0] LAST_BANK = LAST_BANK_INT[BANK_ID_W:0];

  input wire clk;
  input wire rst_n;

  // SNOOP SENT ON THE CORE PORT THIS CYCLE
  input wire snp_sent;
  input wire [STAG_W-1:0] snp_sent_stag;
  input wire [LA_W-1:0] snp_sent_line;

  // REGISTERED CORE BEAT
  input wire srsp_valid_c1;
  input wire [OP_W-1:0] srsp_opcode_c1;
  input wire [LA_W-1:0] srsp_addr_c1;
  input wire [STAG_W-1:0] srsp_stag_c1;
  input wire [TXN_W-1:0] srsp_txn_c1;
  input wire srsp_last_c1;

  // CORE BEAT DATA, A CYCLE AHEAD OF THE REGISTERED BEAT
  input wire srsp_beat_valid;
  input wire [BEAT_W-1:0] srsp_beat_data;

  // HEAD BEAT
  output wire adp_srsp_valid;
  output wire [BANK_ID_W-1:0] adp_srsp_bank;
  output wire [OP_W-1:0] adp_srsp_opcode;
  output wire [LA_W-1:0] adp_srsp_addr;
  output wire [STAG_W-1:0] adp_srsp_stag;
  output wire [TXN_W-1:0] adp_srsp_txn;
  output wire adp_srsp_last;
  output wire [BEAT_W-1:0] adp_srsp_data;
  input wire xbar_srsp_take;
  output wire srsp_release;

  reg [DEPTH-1:0] entry_done;  // every beat of the message is stored
  reg [DEPTH-1:0] entry_two_beat;
  reg [DEPTH-1:0] entry_drop;  // snoop response that answers no snoop
  reg [DEPTH*BANK_ID_W-1:0] entry_bank;
  reg [DEPTH*OP_W-1:0] entry_opcode;
  reg [DEPTH*LA_W-1:0] entry_addr;
  reg [DEPTH*STAG_W-1:0] entry_stag;
  reg [DEPTH*TXN_W-1:0] entry_txn;
  reg write_ptr;
  reg write_beat;
  reg read_ptr;
  reg read_beat;
  reg read_on;

  wire [BANK_ID_W-1:0] dest_bank_c1;
  wire [BANK_ID_W:0] dest_wide_c1;
  wire snoop_c1;
  wire drop_c1;
  reg [BANKS-1:0] answers;
  reg [BANKS-1:0] sent_v;  // a snoop of the bank is outstanding at the port
  reg [BANKS*IDX_W-1:0] sent_idx;
  reg [BANKS*LA_W-1:0] sent_line;
  reg [LA_W-1:0] answer_line;  // line of the snoop that a response answers
  wire drop_head;
  wire head_last;
  wire pop;
  wire read_ptr_next;
  wire data_ptr;
  wire data_beat;
  wire [BEAT_W-1:0] beat0_rdata;
  wire [BEAT_W-1:0] beat1_rdata;

  // Writebacks and evicts go to the home bank of the line, snoop responses
  // to the bank named in the snoop tag.
  assign dest_bank_c1 = (srsp_opcode_c1 == CL2_SRSP_WRITEBACK || srsp_opcode_c1 == CL2_SRSP_EVICT) ?
      cl2_bank_of(
      srsp_addr_c1
  ) : srsp_stag_c1[STAG_W-1-:BANK_ID_W];

  // SNOOPS OUTSTANDING AT THE PORT
  // A bank keeps at most one snoop outstanding to a core until the answer
  // reaches it, so one tag per bank is recorded from the snoop's SNP cycle.
  // A snoop response without a recorded tag, sent early or a second time, is
  // taken whole and dropped at the head, as is a message routed by its tag
  // to a bank past BANKS, so its credit returns and no bank sees it. An
  // answer goes on with the snooped line in place of its own address field.
  assign snoop_c1 = srsp_opcode_c1 < CL2_SRSP_WRITEBACK;
  assign dest_wide_c1 = {1'b0, dest_bank_c1};

  always @(*) begin : answer_match
    integer b;

    answer_line = srsp_addr_c1;
    for (b = 0; b < BANKS; b = b + 1) begin
      answers[b] = sent_v[b] && srsp_stag_c1[STAG_W-1-:BANK_ID_W] == b[BANK_ID_W-1:0] &&
          sent_idx[b*IDX_W+:IDX_W] == srsp_stag_c1[IDX_W-1:0];
      if (snoop_c1 && answers[b]) begin
        answer_line = sent_line[b*LA_W+:LA_W];
      end
    end
  end

  assign drop_c1 = (snoop_c1 && answers == {BANKS{1'b0}}) || dest_wide_c1 > LAST_BANK;

  always @(posedge clk or negedge rst_n) begin : sent_record
    integer b;

    if (!rst_n) begin
      sent_v <= {BANKS{1'b0}};
    end else begin
      for (b = 0; b < BANKS; b = b + 1) begin
        if (srsp_valid_c1 && !write_beat && snoop_c1 && answers[b]) begin
          sent_v[b] <= 1'b0;
        end
        if (snp_sent && snp_sent_stag[STAG_W-1-:BANK_ID_W] == b[BANK_ID_W-1:0]) begin
          sent_v[b] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin : sent_tags
    integer b;

    for (b = 0; b < BANKS; b = b + 1) begin
      if (snp_sent && snp_sent_stag[STAG_W-1-:BANK_ID_W] == b[BANK_ID_W-1:0]) begin
        sent_idx[b*IDX_W+:IDX_W] <= snp_sent_stag[IDX_W-1:0];
        sent_line[b*LA_W+:LA_W]  <= snp_sent_line;
      end
    end
  end

  // HEAD
  assign drop_head = entry_done[read_ptr] && entry_drop[read_ptr];
  assign head_last = !entry_two_beat[read_ptr] || read_beat;
  assign pop = (xbar_srsp_take && head_last) || drop_head;
  assign adp_srsp_valid = entry_done[read_ptr] && !entry_drop[read_ptr];
  assign adp_srsp_bank = entry_bank[read_ptr*BANK_ID_W+:BANK_ID_W];
  assign adp_srsp_opcode = entry_opcode[read_ptr*OP_W+:OP_W];
  assign adp_srsp_addr = entry_addr[read_ptr*LA_W+:LA_W];
  assign adp_srsp_stag = entry_stag[read_ptr*STAG_W+:STAG_W];
  assign adp_srsp_txn = entry_txn[read_ptr*TXN_W+:TXN_W];
  assign adp_srsp_last = head_last;
  assign adp_srsp_data = read_beat ? beat1_rdata : beat0_rdata;
  assign srsp_release = pop;

  // LINE DATA
  // One RAM per beat, one row per entry. Both RAMs read the entry that is
  // head in the next cycle, so a head offered in cycle t has beat 0 in the
  // read register when it is taken in t+1 and beat 1 in t+2. The data is
  // written from the core port a cycle ahead of the registered beat, which
  // is what makes a head readable in the first cycle it is offered.
  assign read_ptr_next = read_ptr ^ pop;
  assign data_ptr = (srsp_valid_c1 && srsp_last_c1) ? !write_ptr : write_ptr;
  assign data_beat = srsp_valid_c1 ? !srsp_last_c1 : write_beat;

  cl2_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(BEAT_W)
  ) u_beat0 (
      .clk  (clk),
      .re   (read_on),
      .raddr(read_ptr_next),
      .rdata(beat0_rdata),
      .we   (srsp_beat_valid && !data_beat),
      .waddr(data_ptr),
      .wdata(srsp_beat_data)
  );

  cl2_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(BEAT_W)
  ) u_beat1 (
      .clk  (clk),
      .re   (read_on),
      .raddr(read_ptr_next),
      .rdata(beat1_rdata),
      .we   (srsp_beat_valid && data_beat),
      .waddr(data_ptr),
      .wdata(srsp_beat_data)
  );

  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_done     <= {DEPTH{1'b0}};
      entry_two_beat <= {DEPTH{1'b0}};
      entry_drop     <= {DEPTH{1'b0}};
      write_ptr      <= 1'b0;
      write_beat     <= 1'b0;
      read_ptr       <= 1'b0;
      read_beat      <= 1'b0;
      read_on        <= 1'b0;
    end else begin
      read_on <= 1'b1;
      if (srsp_valid_c1) begin
        if (!write_beat) begin
          entry_two_beat[write_ptr] <= !srsp_last_c1;
          entry_drop[write_ptr]     <= drop_c1;
        end
        if (srsp_last_c1) begin
          entry_done[write_ptr] <= 1'b1;
          write_ptr             <= !write_ptr;
          write_beat            <= 1'b0;
        end else begin
          write_beat <= 1'b1;
        end
      end
      if (pop) begin
        entry_done[read_ptr] <= 1'b0;
        read_ptr             <= !read_ptr;
        read_beat            <= 1'b0;
      end else if (xbar_srsp_take) begin
        read_beat <= 1'b1;
      end
    end
  end

  // PAYLOAD
  always @(posedge clk) begin
    if (srsp_valid_c1 && !write_beat) begin
      entry_bank[write_ptr*BANK_ID_W+:BANK_ID_W] <= dest_bank_c1;
      entry_opcode[write_ptr*OP_W+:OP_W]         <= srsp_opcode_c1;
      entry_addr[write_ptr*LA_W+:LA_W]           <= answer_line;
      entry_stag[write_ptr*STAG_W+:STAG_W]       <= srsp_stag_c1;
      entry_txn[write_ptr*TXN_W+:TXN_W]          <= srsp_txn_c1;
    end
  end

endmodule
