// Snoop response and writeback FIFO of one core port, two messages deep.
module cl2_srsp_fifo #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512
) (
    clk,
    rst_n,
    srsp_valid_c1,
    srsp_opcode_c1,
    srsp_addr_c1,
    srsp_stag_c1,
    srsp_txn_c1,
    srsp_last_c1,
    srsp_data_c1,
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

  input wire clk;
  input wire rst_n;

  // REGISTERED CORE BEAT
  input wire srsp_valid_c1;
  input wire [OP_W-1:0] srsp_opcode_c1;
  input wire [LA_W-1:0] srsp_addr_c1;
  input wire [STAG_W-1:0] srsp_stag_c1;
  input wire [TXN_W-1:0] srsp_txn_c1;
  input wire srsp_last_c1;
  input wire [BEAT_W-1:0] srsp_data_c1;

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
  reg [DEPTH*BANK_ID_W-1:0] entry_bank;
  reg [DEPTH*OP_W-1:0] entry_opcode;
  reg [DEPTH*LA_W-1:0] entry_addr;
  reg [DEPTH*STAG_W-1:0] entry_stag;
  reg [DEPTH*TXN_W-1:0] entry_txn;
  reg [DEPTH*BEAT_W-1:0] entry_data0;
  reg [DEPTH*BEAT_W-1:0] entry_data1;
  reg write_ptr;
  reg write_beat;
  reg read_ptr;
  reg read_beat;

  wire [BANK_ID_W-1:0] dest_bank_c1;
  wire head_last;
  wire pop;

  // Writebacks and evicts go to the home bank of the line, snoop responses
  // to the bank named in the snoop tag.
  assign dest_bank_c1 = (srsp_opcode_c1 == CL2_SRSP_WRITEBACK || srsp_opcode_c1 == CL2_SRSP_EVICT) ?
      cl2_bank_of(
      srsp_addr_c1
  ) : srsp_stag_c1[STAG_W-1-:BANK_ID_W];

  // HEAD
  assign head_last = !entry_two_beat[read_ptr] || read_beat;
  assign pop = xbar_srsp_take && head_last;
  assign adp_srsp_valid = entry_done[read_ptr];
  assign adp_srsp_bank = entry_bank[read_ptr*BANK_ID_W+:BANK_ID_W];
  assign adp_srsp_opcode = entry_opcode[read_ptr*OP_W+:OP_W];
  assign adp_srsp_addr = entry_addr[read_ptr*LA_W+:LA_W];
  assign adp_srsp_stag = entry_stag[read_ptr*STAG_W+:STAG_W];
  assign adp_srsp_txn = entry_txn[read_ptr*TXN_W+:TXN_W];
  assign adp_srsp_last = head_last;
  assign adp_srsp_data = read_beat ? entry_data1[read_ptr*BEAT_W+:BEAT_W] :
      entry_data0[read_ptr*BEAT_W+:BEAT_W];
  assign srsp_release = pop;

  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_done     <= {DEPTH{1'b0}};
      entry_two_beat <= {DEPTH{1'b0}};
      write_ptr      <= 1'b0;
      write_beat     <= 1'b0;
      read_ptr       <= 1'b0;
      read_beat      <= 1'b0;
    end else begin
      if (srsp_valid_c1) begin
        if (!write_beat) begin
          entry_two_beat[write_ptr] <= !srsp_last_c1;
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
      entry_addr[write_ptr*LA_W+:LA_W]           <= srsp_addr_c1;
      entry_stag[write_ptr*STAG_W+:STAG_W]       <= srsp_stag_c1;
      entry_txn[write_ptr*TXN_W+:TXN_W]          <= srsp_txn_c1;
      entry_data0[write_ptr*BEAT_W+:BEAT_W]      <= srsp_data_c1;
    end
    if (srsp_valid_c1 && write_beat) begin
      entry_data1[write_ptr*BEAT_W+:BEAT_W] <= srsp_data_c1;
    end
  end

endmodule
