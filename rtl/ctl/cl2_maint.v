// Maintenance sequencer: single operations by address or by way, and the flush.
module cl2_maint #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512
) (
    clk,
    rst_n,
    ctl_reg_addr,
    ctl_reg_pwrite,
    ctl_reg_wdata,
    ctl_reg_wmask,
    ctl_reg_write,
    ctl_init_done,
    mnt_reg_rdata,
    mnt_reg_hit,
    mnt_reg_err,
    mnt_int_set,
    mnt_req_valid,
    mnt_req_op,
    mnt_req_line,
    mnt_req_set,
    mnt_req_way,
    bank_mnt_take,
    bank_mnt_done,
    bank_mnt_status,
    mnt_fence_open,
    mnt_fence_close,
    mnt_fence_line,
    mnt_fence_mask,
    axm_fence_done,
    axm_fence_err
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  /* verilator lint_off UNUSEDSIGNAL */  // the bank hash ignores bank bits above the bank count
  `include "cl2_defs.vh"
  `include "cl2_geom.vh"
  `include "cl2_regs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  // CONSTANTS
  localparam integer DATA_W = CL2_APB_DATA_W;
  localparam integer PROGRESS_W = CL2_BANK_W + CL2_SET_W + 1;  // 0 to BANKS * SETS
  localparam integer SETS_W = CL2_SET_W + 1;  // sets finished in one bank
  localparam integer STATUS_OP_W = CL2_STATUS_W;
  localparam integer ADDR_LO_W = DATA_W - CL2_OFFSET_W;  // PA[31:6]
  localparam integer LAST_BANK = BANKS - 1;
  localparam [CL2_SEL_W-1:0] BANK_MASK = LAST_BANK[CL2_SEL_W-1:0];
  localparam integer INT_MNT_W = 2;
  localparam integer INT_OP = 0;
  localparam integer INT_FLUSH = 1;
  localparam [CL2_LA_W-1:0] LINE_MASK = {CL2_LA_W{1'b1}};
  localparam [CL2_LA_W-1:0] SET_MASK = {{(CL2_LA_W - CL2_SET_W) {1'b0}}, {CL2_SET_W{1'b1}}}
      << CL2_BANK_W;
  localparam [BANKS-1:0] ALL_BANKS = {BANKS{1'b1}};

  // PORTS
  input wire clk;
  input wire rst_n;

  /* verilator lint_off UNUSEDSIGNAL */  // word address, bits 1:0 are zero
  input wire [CL2_APB_ADDR_W-1:0] ctl_reg_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire ctl_reg_pwrite;
  input wire [DATA_W-1:0] ctl_reg_wdata;
  input wire [DATA_W-1:0] ctl_reg_wmask;
  input wire ctl_reg_write;
  input wire ctl_init_done;
  output reg [DATA_W-1:0] mnt_reg_rdata;
  output reg mnt_reg_hit;
  output wire mnt_reg_err;
  output wire [INT_MNT_W-1:0] mnt_int_set;

  output wire [BANKS-1:0] mnt_req_valid;
  output wire [BANKS*CL2_MOP_W-1:0] mnt_req_op;
  output wire [BANKS*CL2_LA_W-1:0] mnt_req_line;
  output wire [BANKS*CL2_SET_W-1:0] mnt_req_set;
  output wire [BANKS*CL2_WAY_W-1:0] mnt_req_way;
  input wire [BANKS-1:0] bank_mnt_take;
  input wire [BANKS-1:0] bank_mnt_done;
  input wire [BANKS*CL2_STATUS_W-1:0] bank_mnt_status;

  output reg [BANKS-1:0] mnt_fence_open;
  output reg [BANKS-1:0] mnt_fence_close;
  output reg [CL2_LA_W-1:0] mnt_fence_line;
  output reg [CL2_LA_W-1:0] mnt_fence_mask;
  input wire [BANKS-1:0] axm_fence_done;
  input wire [BANKS-1:0] axm_fence_err;

  reg [CL2_LA_W-1:0] addr_line_q;
  reg [CL2_WAY_W-1:0] row_way_q;
  reg [CL2_SET_W-1:0] row_set_q;
  reg [CL2_SEL_W-1:0] row_bank_q;
  reg op_busy_q;
  reg op_fence_q;  // the bank has finished, the fence is closed
  reg [CL2_SEL_W-1:0] op_bank_q;
  reg [STATUS_OP_W-1:0] op_bank_status_q;
  reg [STATUS_OP_W-1:0] op_status_q;
  reg flush_busy_q;
  reg [BANKS-1:0] flush_closed_q;
  reg [BANKS-1:0] flush_fenced_q;
  reg flush_bus_error_q;
  reg [PROGRESS_W-1:0] progress_q;
  wire [BANKS-1:0] walk_idle;
  wire [BANKS-1:0] walk_error;
  wire [BANKS*SETS_W-1:0] walk_sets;

  // A command is refused until every bank has initialized its tags, and
  // while an operation or a flush runs.
  wire busy = !ctl_init_done || op_busy_q || flush_busy_q;

  // REGISTER DECODE
  reg read_only;
  reg select_cmd;
  reg select_addr_lo;
  reg select_addr_hi;
  reg select_row;
  reg select_flush;
  wire [CL2_MOP_W-1:0] cmd_op = ctl_reg_wdata[CL2_MNT_CMD_OP_LSB+:CL2_MOP_W];
  wire cmd_known = cmd_op <= CL2_MOP_CLEAN_INV_WAY;
  wire flush_bit = ctl_reg_wdata[CL2_FLUSH_CTRL_START];

  always @* begin
    mnt_reg_rdata  = {DATA_W{1'b0}};
    mnt_reg_hit    = 1'b1;
    read_only      = 1'b0;
    select_cmd     = 1'b0;
    select_addr_lo = 1'b0;
    select_addr_hi = 1'b0;
    select_row     = 1'b0;
    select_flush   = 1'b0;
    case (ctl_reg_addr)
      CL2_REG_MNT_CMD: begin
        select_cmd = 1'b1;
      end
      CL2_REG_MNT_STATUS: begin
        mnt_reg_rdata[CL2_MNT_STATUS_BUSY] = busy;
        mnt_reg_rdata[CL2_MNT_STATUS_FLUSH] = flush_busy_q;
        mnt_reg_rdata[CL2_MNT_STATUS_OP_LSB+:STATUS_OP_W] = op_status_q;
        mnt_reg_rdata[CL2_MNT_STATUS_FLUSH_ERR] = (|walk_error) || flush_bus_error_q;
        read_only = 1'b1;
      end
      CL2_REG_MNT_ADDR_LO: begin
        mnt_reg_rdata  = {addr_line_q[ADDR_LO_W-1:0], {CL2_OFFSET_W{1'b0}}};
        select_addr_lo = 1'b1;
      end
      CL2_REG_MNT_ADDR_HI: begin
        mnt_reg_rdata[CL2_MNT_ADDR_HI_W-1:0] = addr_line_q[CL2_LA_W-1:ADDR_LO_W];
        select_addr_hi = 1'b1;
      end
      CL2_REG_MNT_ROW: begin
        mnt_reg_rdata[CL2_MNT_ROW_WAY_LSB+:CL2_WAY_W] = row_way_q;
        mnt_reg_rdata[CL2_MNT_ROW_SET_LSB+:CL2_SET_W] = row_set_q;
        mnt_reg_rdata[CL2_MNT_ROW_BANK_LSB+:CL2_SEL_W] = row_bank_q;
        select_row = 1'b1;
      end
      CL2_REG_FLUSH_CTRL: begin
        select_flush = 1'b1;
      end
      CL2_REG_FLUSH_PROGRESS: begin
        mnt_reg_rdata[PROGRESS_W-1:0] = progress_q;
        read_only = 1'b1;
      end
      default: begin
        mnt_reg_hit = 1'b0;
      end
    endcase
  end

  // The refusal is decided in the setup phase. Nothing can start between
  // setup and access, so a command not refused still finds the sequencer
  // free when it is written.
  assign mnt_reg_err = ctl_reg_pwrite && ((read_only) || (select_cmd && (busy || !cmd_known))
      || (select_flush && flush_bit && busy));

  wire [DATA_W-1:0] write_bits = ctl_reg_wdata & ctl_reg_wmask;
  wire cmd_start = ctl_reg_write && select_cmd;
  wire flush_start = ctl_reg_write && select_flush && flush_bit;

  // PARAMETER REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_line_q <= {CL2_LA_W{1'b0}};
      row_way_q   <= {CL2_WAY_W{1'b0}};
      row_set_q   <= {CL2_SET_W{1'b0}};
      row_bank_q  <= {CL2_SEL_W{1'b0}};
    end else if (ctl_reg_write) begin
      if (select_addr_lo) begin
        addr_line_q[ADDR_LO_W-1:0] <= (addr_line_q[ADDR_LO_W-1:0]
            & ~ctl_reg_wmask[DATA_W-1:CL2_OFFSET_W]) | write_bits[DATA_W-1:CL2_OFFSET_W];
      end
      if (select_addr_hi) begin
        addr_line_q[CL2_LA_W-1:ADDR_LO_W] <= (addr_line_q[CL2_LA_W-1:ADDR_LO_W]
            & ~ctl_reg_wmask[CL2_MNT_ADDR_HI_W-1:0]) | write_bits[CL2_MNT_ADDR_HI_W-1:0];
      end
      if (select_row) begin
        row_way_q <= (row_way_q & ~ctl_reg_wmask[CL2_MNT_ROW_WAY_LSB+:CL2_WAY_W])
            | write_bits[CL2_MNT_ROW_WAY_LSB+:CL2_WAY_W];
        row_set_q <= (row_set_q & ~ctl_reg_wmask[CL2_MNT_ROW_SET_LSB+:CL2_SET_W])
            | write_bits[CL2_MNT_ROW_SET_LSB+:CL2_SET_W];
        row_bank_q <= ((row_bank_q & ~ctl_reg_wmask[CL2_MNT_ROW_BANK_LSB+:CL2_SEL_W])
            | write_bits[CL2_MNT_ROW_BANK_LSB+:CL2_SEL_W]) & BANK_MASK;
      end
    end
  end

  // SINGLE OPERATION
  // A by-address operation goes to the bank of its line, a by-way operation
  // to the bank in MNT_ROW.
  wire by_address = (cmd_op == CL2_MOP_CLEAN_ADDR) || (cmd_op == CL2_MOP_CLEAN_INV_ADDR);
  /* verilator lint_off UNUSEDSIGNAL */  // bank bits above the bank count are zero
  wire [CL2_BANK_ID_W-1:0] address_bank = cl2_bank_of(addr_line_q);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CL2_SEL_W-1:0] cmd_bank = by_address ? address_bank[CL2_SEL_W-1:0] : row_bank_q;
  wire [CL2_LA_W-1:0] load_line = by_address ? addr_line_q : {CL2_LA_W{1'b0}};
  wire [CL2_SET_W-1:0] load_set = by_address ? cl2_set_of(addr_line_q) : row_set_q;
  wire [CL2_WAY_W-1:0] load_way = by_address ? {CL2_WAY_W{1'b0}} : row_way_q;
  wire op_finished = op_busy_q && !op_fence_q && bank_mnt_done[op_bank_q];
  wire op_done = op_busy_q && op_fence_q && axm_fence_done[op_bank_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_busy_q        <= 1'b0;
      op_fence_q       <= 1'b0;
      op_bank_q        <= {CL2_SEL_W{1'b0}};
      op_bank_status_q <= CL2_STATUS_OKAY;
      op_status_q      <= CL2_STATUS_OKAY;
    end else if (cmd_start) begin
      op_busy_q  <= 1'b1;
      op_fence_q <= 1'b0;
      op_bank_q  <= cmd_bank;
    end else if (op_finished) begin
      op_fence_q       <= 1'b1;
      op_bank_status_q <= bank_mnt_status[op_bank_q*CL2_STATUS_W+:CL2_STATUS_W];
    end else if (op_done) begin
      op_busy_q   <= 1'b0;
      op_fence_q  <= 1'b0;
      op_status_q <= axm_fence_err[op_bank_q] ? CL2_STATUS_BUS_ERR : op_bank_status_q;
    end
  end

  // FLUSH
  // Every bank walks its own rows. A bank's fence is closed once its walk
  // has had all of its operations taken and finished, and the flush ends
  // when every fence has answered.
  wire [BANKS-1:0] flush_fenced = flush_fenced_q | axm_fence_done;
  wire flush_end = flush_busy_q && (&flush_fenced);
  wire [BANKS-1:0] flush_close = {BANKS{flush_busy_q}} & walk_idle & ~flush_closed_q;
  reg [PROGRESS_W-1:0] progress_sum;

  always @* begin : progress_add
    integer bank;
    progress_sum = {PROGRESS_W{1'b0}};
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      progress_sum = progress_sum + {{(PROGRESS_W - SETS_W) {1'b0}}, walk_sets[bank*SETS_W+:SETS_W]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_busy_q <= 1'b0;
      progress_q   <= {PROGRESS_W{1'b0}};
    end else begin
      if (flush_start) begin
        flush_busy_q <= 1'b1;
      end else if (flush_end) begin
        flush_busy_q <= 1'b0;
      end
      progress_q <= flush_start ? {PROGRESS_W{1'b0}} : progress_sum;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_closed_q    <= {BANKS{1'b0}};
      flush_fenced_q    <= {BANKS{1'b0}};
      flush_bus_error_q <= 1'b0;
    end else if (flush_start) begin
      flush_closed_q    <= {BANKS{1'b0}};
      flush_fenced_q    <= {BANKS{1'b0}};
      flush_bus_error_q <= 1'b0;
    end else if (flush_busy_q) begin
      flush_closed_q <= flush_closed_q | flush_close;
      flush_fenced_q <= flush_fenced;
      if (|(axm_fence_done & axm_fence_err)) begin
        flush_bus_error_q <= 1'b1;
      end
    end
  end

  // WRITE FENCE REQUESTS
  // A flush opens every fence with an empty mask, which waits for every
  // write of the bank.
  wire [CL2_LA_W-1:0] set_line = {{(CL2_LA_W - CL2_SET_W) {1'b0}}, row_set_q} << CL2_BANK_W;
  reg [BANKS-1:0] cmd_bank_bit;
  reg [BANKS-1:0] op_bank_bit;

  always @* begin : bank_decode
    integer bank;
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      cmd_bank_bit[bank] = cmd_bank == bank[CL2_SEL_W-1:0];
      op_bank_bit[bank]  = op_bank_q == bank[CL2_SEL_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mnt_fence_open  <= {BANKS{1'b0}};
      mnt_fence_close <= {BANKS{1'b0}};
      mnt_fence_line  <= {CL2_LA_W{1'b0}};
      mnt_fence_mask  <= {CL2_LA_W{1'b0}};
    end else begin
      mnt_fence_open  <= flush_start ? ALL_BANKS : (cmd_start ? cmd_bank_bit : {BANKS{1'b0}});
      mnt_fence_close <= flush_close | (op_finished ? op_bank_bit : {BANKS{1'b0}});
      if (flush_start) begin
        mnt_fence_line <= {CL2_LA_W{1'b0}};
        mnt_fence_mask <= {CL2_LA_W{1'b0}};
      end else if (cmd_start) begin
        mnt_fence_line <= by_address ? addr_line_q : set_line;
        mnt_fence_mask <= by_address ? LINE_MASK : SET_MASK;
      end
    end
  end

  assign mnt_int_set[INT_OP]    = op_done;
  assign mnt_int_set[INT_FLUSH] = flush_end;

  // BANK WALKS
  genvar bank_index;
  generate
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin : g_walk
      cl2_maint_walk #(
          .BANKS(BANKS),
          .SETS (SETS)
      ) u_walk (
          .clk            (clk),
          .rst_n          (rst_n),
          .mnt_walk_start (flush_start),
          .mnt_load_valid (cmd_start && (cmd_bank == bank_index[CL2_SEL_W-1:0])),
          .mnt_load_op    (cmd_op),
          .mnt_load_line  (load_line),
          .mnt_load_set   (load_set),
          .mnt_load_way   (load_way),
          .bank_mnt_take  (bank_mnt_take[bank_index]),
          .bank_mnt_done  (bank_mnt_done[bank_index]),
          .bank_mnt_status(bank_mnt_status[bank_index*CL2_STATUS_W+:CL2_STATUS_W]),
          .mnt_req_valid  (mnt_req_valid[bank_index]),
          .mnt_req_op     (mnt_req_op[bank_index*CL2_MOP_W+:CL2_MOP_W]),
          .mnt_req_line   (mnt_req_line[bank_index*CL2_LA_W+:CL2_LA_W]),
          .mnt_req_set    (mnt_req_set[bank_index*CL2_SET_W+:CL2_SET_W]),
          .mnt_req_way    (mnt_req_way[bank_index*CL2_WAY_W+:CL2_WAY_W]),
          .mnt_walk_idle  (walk_idle[bank_index]),
          .mnt_walk_sets  (walk_sets[bank_index*SETS_W+:SETS_W]),
          .mnt_walk_error (walk_error[bank_index])
      );
    end
  endgenerate

endmodule
