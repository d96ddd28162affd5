// Functional coverage of one bank, sampled at its ports and at P4.
module cl2_bank_cov #(
    parameter integer MSHRS    = 32,
    parameter integer TRACKERS = 24,
    parameter integer VICTIMS  = 8
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input logic        xbar_req_valid,
    input logic [ 3:0] xbar_req_src,
    input logic [ 2:0] xbar_req_opcode,
    input logic [43:0] xbar_req_addr,
    input logic [ 5:0] xbar_req_txn,
    input logic [ 3:0] xbar_req_amo_op,
    input logic        xbar_req_amo_size,

    input logic       bank_rspd_valid,
    input logic [3:0] bank_rspd_dest,
    input logic [2:0] bank_rspd_opcode,
    input logic [1:0] bank_rspd_status,
    input logic [5:0] bank_rspd_txn,
    input logic       bank_rspd_last,
    input logic       bank_rspc_valid,
    input logic [3:0] bank_rspc_dest,
    input logic [2:0] bank_rspc_opcode,
    input logic [1:0] bank_rspc_status,
    input logic [5:0] bank_rspc_txn,

    input logic        bank_snp_valid,
    input logic [ 2:0] bank_snp_core,
    input logic [ 0:0] bank_snp_opcode,
    input logic [37:0] bank_snp_addr,
    input logic [ 7:0] bank_snp_stag,
    input logic [ 7:0] xbar_snp_ready,

    input logic [ 7:0] bank_srsp_ready,
    input logic        xbar_srsp_valid,
    input logic [ 2:0] xbar_srsp_core,
    input logic [ 2:0] xbar_srsp_opcode,
    input logic [37:0] xbar_srsp_addr,
    input logic [ 7:0] xbar_srsp_stag,
    input logic        xbar_srsp_last,

    input logic        bank_ar_valid,
    input logic [37:0] bank_ar_line,
    input logic [ 4:0] bank_ar_mshr,
    input logic        axm_ar_ready,
    input logic        axm_r_valid,
    input logic [ 4:0] axm_r_mshr,
    input logic        axm_r_last,
    input logic        axm_r_err,
    input logic        axm_r_dec,
    input logic        bank_aw_valid,
    input logic        bank_w_valid,

    input logic        mnt_req_valid,
    input logic [ 2:0] mnt_req_op,
    input logic [37:0] mnt_req_line,
    input logic        bank_mnt_take,
    input logic        bank_mnt_done,
    input logic [ 1:0] bank_mnt_status,
    input logic [ 5:0] bank_mshr_used,

    // P0 allocation and the P4 decision
    input logic        p0_alloc,
    input logic [ 4:0] p0_alloc_mshr,
    input logic [ 1:0] p0_opcode,
    input logic [ 3:0] p0_src,
    input logic        p4_req_v,
    input logic        p4_req_new,
    input logic [ 1:0] p4_opcode,
    input logic [ 3:0] p4_src,
    input logic        p4_io,
    input logic        p4_pf,
    input logic        p4_hit,
    input logic [12:0] p4_dir,
    input logic        p4_busy,
    input logic        p4_vic_hit,

    // Resources
    input logic [   VICTIMS-1:0] vic_valid,
    input logic [VICTIMS*38-1:0] vic_line_flat,
    input logic [  TRACKERS-1:0] trk_reserved,
    input logic [          29:0] rsp_avail_flat,
    input logic [          31:0] mshr_valid,
    input logic [          15:0] wb_busy,

    // ECC reports of hits and victims
    input logic ecc_hit_v,
    input logic ecc_hit_uncorr,
    input logic ecc_vic_v,
    input logic ecc_vic_uncorr,

    // Error log ports: data array, fill, protocol, victim RAM
    input logic [ 3:0] bank_err_valid,
    input logic [11:0] bank_err_type
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // LINE STATE CLASSES
  localparam logic [2:0] DIR_UNCACHED = 3'd0;
  localparam logic [2:0] DIR_SHARED_OTHERS = 3'd1;
  localparam logic [2:0] DIR_SHARED_SELF = 3'd2;
  localparam logic [2:0] DIR_OWNED_OTHER = 3'd3;
  localparam logic [2:0] DIR_OWNED_SELF = 3'd4;

  localparam logic [1:0] LOOK_HIT = 2'd0;
  localparam logic [1:0] LOOK_MISS = 2'd1;
  localparam logic [1:0] LOOK_VICTIM = 2'd2;
  localparam logic [1:0] LOOK_CHAIN = 2'd3;

  localparam logic [2:0] MEET_NONE = 3'd0;
  localparam logic [2:0] MEET_FILL = 3'd1;
  localparam logic [2:0] MEET_VICTIM = 3'd2;
  localparam logic [2:0] MEET_MAINT = 3'd3;
  localparam logic [2:0] MEET_IO_WRITE = 3'd4;
  localparam logic [2:0] MEET_AMO = 3'd5;

  localparam logic [2:0] FILL_CORE_READ = 3'd0;
  localparam logic [2:0] FILL_AMO = 3'd1;
  localparam logic [2:0] FILL_IO_READ = 3'd2;
  localparam logic [2:0] FILL_IO_WRITE = 3'd3;
  localparam logic [2:0] FILL_PREFETCH = 3'd4;

  function automatic logic [2:0] dir_class(input logic [12:0] dir, input logic [3:0] src);
    logic [7:0] sharers;
    sharers = dir[CL2_DIR_SHARER_LSB+:CL2_NCORE];
    if (dir[CL2_DIR_OWNER_V])
      return (src < 4'd8 && dir[2:0] == src[2:0]) ? DIR_OWNED_SELF : DIR_OWNED_OTHER;
    if (sharers == 8'd0) return DIR_UNCACHED;
    if (src < 4'd8 && sharers[src[2:0]]) return DIR_SHARED_SELF;
    return DIR_SHARED_OTHERS;
  endfunction

  // Bank operation code of the request at P4
  logic [2:0] p4_bop;
  logic [2:0] p4_class;
  logic [1:0] p4_look;

  always_comb begin
    if (p4_pf) p4_bop = CL2_BOP_PREFETCH;
    else if (p4_io) p4_bop = CL2_BOP_IO_READ + {1'b0, p4_opcode};
    else p4_bop = {1'b0, p4_opcode};
    p4_class = dir_class(p4_dir, (p4_io || p4_pf) ? 4'd8 : p4_src);
    if (p4_busy) p4_look = LOOK_CHAIN;
    else if (p4_vic_hit) p4_look = LOOK_VICTIM;
    else if (p4_hit) p4_look = LOOK_HIT;
    else p4_look = LOOK_MISS;
  end

  // REQUEST AT P4
  covergroup cg_bank_req_look with function sample (logic [2:0] op, logic [1:0] look);
    cp_op: coverpoint op {
      bins read_shared = {CL2_BOP_READ_SHARED};
      bins read_unique = {CL2_BOP_READ_UNIQUE};
      bins clean_unique = {CL2_BOP_CLEAN_UNIQUE};
      bins amo = {CL2_BOP_AMO};
      bins io_read = {CL2_BOP_IO_READ};
      bins io_write = {CL2_BOP_IO_WRITE};
      bins io_merge = {CL2_BOP_IO_MERGE};
      bins prefetch = {CL2_BOP_PREFETCH};
    }
    cp_look: coverpoint look {
      bins hit = {LOOK_HIT};
      bins miss = {LOOK_MISS};
      bins victim = {LOOK_VICTIM};
      bins chain = {LOOK_CHAIN};
    }
    x_op_look: cross cp_op, cp_look;
  endgroup

  // Sampled on hits only, where the directory entry is the line's.
  covergroup cg_bank_req_dir with function sample (logic [2:0] op, logic [2:0] state, logic dirty);
    cp_op: coverpoint op {
      bins read_shared = {CL2_BOP_READ_SHARED};
      bins read_unique = {CL2_BOP_READ_UNIQUE};
      bins clean_unique = {CL2_BOP_CLEAN_UNIQUE};
      bins amo = {CL2_BOP_AMO};
      bins io_read = {CL2_BOP_IO_READ};
      bins io_write = {CL2_BOP_IO_WRITE};
      bins io_merge = {CL2_BOP_IO_MERGE};
      bins prefetch = {CL2_BOP_PREFETCH};
    }
    cp_state: coverpoint state {
      bins uncached = {DIR_UNCACHED};
      bins shared_others = {DIR_SHARED_OTHERS};
      bins shared_self = {DIR_SHARED_SELF};
      bins owned_other = {DIR_OWNED_OTHER};
      bins owned_self = {DIR_OWNED_SELF};
    }
    cp_dirty: coverpoint dirty {bins clean = {0}; bins dirty = {1};}
    x_op_state: cross cp_op, cp_state, cp_dirty{
      // The I/O port and the prefetcher hold no L1 copy of their own.
      ignore_bins io_read_self = binsof (cp_op.io_read) && binsof (cp_state.shared_self);
      ignore_bins io_read_owner = binsof (cp_op.io_read) && binsof (cp_state.owned_self);
      ignore_bins io_write_self = binsof (cp_op.io_write) && binsof (cp_state.shared_self);
      ignore_bins io_write_owner = binsof (cp_op.io_write) && binsof (cp_state.owned_self);
      ignore_bins io_merge_self = binsof (cp_op.io_merge) && binsof (cp_state.shared_self);
      ignore_bins io_merge_owner = binsof (cp_op.io_merge) && binsof (cp_state.owned_self);
      ignore_bins prefetch_self = binsof (cp_op.prefetch) && binsof (cp_state.shared_self);
      ignore_bins prefetch_owner = binsof (cp_op.prefetch) && binsof (cp_state.owned_self);
      // A compliant L1 sends no ReadShared for a line it holds, and no
      // ReadUnique or CleanUnique for a line it owns.
      ignore_bins read_shared_self = binsof (cp_op.read_shared) && binsof (cp_state.shared_self);
      ignore_bins read_shared_owner = binsof (cp_op.read_shared) && binsof (cp_state.owned_self);
      ignore_bins read_unique_owner = binsof (cp_op.read_unique) && binsof (cp_state.owned_self);
      ignore_bins clean_unique_owner = binsof (cp_op.clean_unique) && binsof (cp_state.owned_self);
    }
  endgroup

  // Sampled at the first P4 of an AMO, with the operation and size it
  // brought in at P0 four cycles earlier.
  covergroup cg_bank_amo with function sample (logic [3:0] op, logic size, logic [2:0] state);
    cp_op: coverpoint op {
      bins swap = {CL2_AMO_SWAP};
      bins add = {CL2_AMO_ADD};
      bins and_op = {CL2_AMO_AND};
      bins or_op = {CL2_AMO_OR};
      bins xor_op = {CL2_AMO_XOR};
      bins min = {CL2_AMO_MIN};
      bins max = {CL2_AMO_MAX};
      bins minu = {CL2_AMO_MINU};
      bins maxu = {CL2_AMO_MAXU};
      bins unsupported = {[9 : 15]};
    }
    cp_size: coverpoint size {bins word = {0}; bins double = {1};}
    cp_state: coverpoint state {
      bins miss = {3'd0};
      bins victim = {3'd1};
      bins chain = {3'd2};
      bins uncached = {3'd3};
      bins shared = {3'd4};
      bins owned_self = {3'd5};
      bins owned_other = {3'd6};
    }
    x_op_size_state: cross cp_op, cp_size, cp_state;
  endgroup

  cg_bank_req_look u_req_look = new();
  cg_bank_req_dir u_req_dir = new();
  cg_bank_amo u_amo = new();

  logic [3:0] amo_op_pipe[4];
  logic [3:0] amo_size_pipe;
  logic [3:0] amo_new_pipe;
  logic [2:0] amo_state;

  always_comb begin
    case (p4_look)
      LOOK_MISS: amo_state = 3'd0;
      LOOK_VICTIM: amo_state = 3'd1;
      LOOK_CHAIN: amo_state = 3'd2;
      default:
      case (p4_class)
        DIR_UNCACHED: amo_state = 3'd3;
        DIR_SHARED_OTHERS, DIR_SHARED_SELF: amo_state = 3'd4;
        DIR_OWNED_SELF: amo_state = 3'd5;
        default: amo_state = 3'd6;
      endcase
    endcase
  end

  always @(posedge clk) begin
    amo_new_pipe   <= {amo_new_pipe[2:0], xbar_req_valid && xbar_req_opcode == CL2_BOP_AMO};
    amo_size_pipe  <= {amo_size_pipe[2:0], xbar_req_amo_size};
    amo_op_pipe[0] <= xbar_req_amo_op;
    for (int stage = 1; stage < 4; stage++) amo_op_pipe[stage] <= amo_op_pipe[stage-1];
    if (rst_n && p4_req_v) begin
      u_req_look.sample(p4_bop, p4_look);
      if (p4_look == LOOK_HIT) u_req_dir.sample(p4_bop, p4_class, p4_dir[CL2_DIR_DIRTY]);
      if (p4_req_new && p4_bop == CL2_BOP_AMO) begin
        // The AMO fields are taken from the port four cycles before P4.
        if (!amo_new_pipe[3]) $error("cl2_bank_cov: new AMO at P4 without one at P0");
        u_amo.sample(amo_op_pipe[3], amo_size_pipe[3], amo_state);
      end
    end
  end

  // SNOOPS AND THEIR RESPONSES
  // Every snoop sent is followed by its stag until the response arrives. A
  // WriteBack or Evict of the snooped line from the snooped core in that
  // time has crossed it.
  localparam logic [1:0] CROSS_NONE = 2'd0;
  localparam logic [1:0] CROSS_WRITEBACK = 2'd1;
  localparam logic [1:0] CROSS_EVICT = 2'd2;

  logic [63:0] snp_out;
  logic [2:0] snp_core[64];
  logic [37:0] snp_line[64];
  logic snp_op[64];
  logic [1:0] snp_cross[64];
  logic [7:0] srsp_mid;  // second beat of a message due, per core

  covergroup cg_bank_snoop with function sample (logic op, logic [2:0] rsp, logic [1:0] crossed);
    cp_snoop: coverpoint op {
      bins snp_shared = {CL2_SNP_SHARED}; bins snp_invalidate = {CL2_SNP_INVALIDATE};
    }
    cp_rsp: coverpoint rsp {
      bins resp_i = {CL2_SRSP_INV};
      bins resp_s = {CL2_SRSP_SHARED};
      bins resp_i_data = {CL2_SRSP_INV_DATA};
      bins resp_s_data = {CL2_SRSP_SHARED_DATA};
    }
    cp_crossed: coverpoint crossed {
      bins none = {CROSS_NONE}; bins writeback = {CROSS_WRITEBACK}; bins evict = {CROSS_EVICT};
    }
    x_snoop_rsp: cross cp_snoop, cp_rsp, cp_crossed{
      // A compliant L1 answers SnpInvalidate with an I response only.
      ignore_bins inv_resp_s = binsof (cp_snoop.snp_invalidate) && binsof (cp_rsp.resp_s);
      ignore_bins inv_resp_s_data = binsof (cp_snoop.snp_invalidate) && binsof (cp_rsp.resp_s_data);
      // After its WriteBack or Evict the core holds the line in I, and
      // answers SnpRespI.
      ignore_bins wb_resp_s = binsof (cp_rsp.resp_s) && binsof (cp_crossed.writeback);
      ignore_bins wb_resp_i_data = binsof (cp_rsp.resp_i_data) && binsof (cp_crossed.writeback);
      ignore_bins wb_resp_s_data = binsof (cp_rsp.resp_s_data) && binsof (cp_crossed.writeback);
      ignore_bins evict_resp_s = binsof (cp_rsp.resp_s) && binsof (cp_crossed.evict);
      ignore_bins evict_resp_i_data = binsof (cp_rsp.resp_i_data) && binsof (cp_crossed.evict);
      ignore_bins evict_resp_s_data = binsof (cp_rsp.resp_s_data) && binsof (cp_crossed.evict);
    }
  endgroup

  cg_bank_snoop u_snoop = new();

  logic srsp_first;
  logic [5:0] srsp_idx;

  assign srsp_first = xbar_srsp_valid && !srsp_mid[xbar_srsp_core];
  assign srsp_idx   = xbar_srsp_stag[CL2_STAG_IDX_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_out  <= '0;
      srsp_mid <= '0;
    end else begin
      if (xbar_srsp_valid) srsp_mid[xbar_srsp_core] <= !xbar_srsp_last;
      if (srsp_first && xbar_srsp_opcode >= CL2_SRSP_WRITEBACK) begin
        for (int idx = 0; idx < 64; idx++) begin
          if (snp_out[idx] && snp_core[idx] == xbar_srsp_core && snp_line[idx] == xbar_srsp_addr)
            snp_cross[idx] <= (xbar_srsp_opcode == CL2_SRSP_WRITEBACK) ? CROSS_WRITEBACK : CROSS_EVICT;
        end
      end
      if (srsp_first && xbar_srsp_opcode < CL2_SRSP_WRITEBACK && snp_out[srsp_idx]) begin
        u_snoop.sample(snp_op[srsp_idx], xbar_srsp_opcode, snp_cross[srsp_idx]);
        snp_out[srsp_idx] <= 1'b0;
      end
      if (bank_snp_valid && xbar_snp_ready[bank_snp_core]) begin
        snp_out[bank_snp_stag[5:0]]   <= 1'b1;
        snp_core[bank_snp_stag[5:0]]  <= bank_snp_core;
        snp_line[bank_snp_stag[5:0]]  <= bank_snp_addr;
        snp_op[bank_snp_stag[5:0]]    <= bank_snp_opcode[0];
        snp_cross[bank_snp_stag[5:0]] <= CROSS_NONE;
      end
    end
  end

  // SAME-LINE WORK IN FLIGHT
  // A new request is sampled with the oldest kind of work it meets on its
  // line: a fill (AR taken, last R beat not yet), a victim entry, a
  // by-address maintenance operation, an I/O write or an AMO not yet answered.
  logic [31:0] fill_out;
  logic [37:0] fill_line[32];
  logic mnt_out;
  logic [37:0] mnt_line;
  logic [2:0] mnt_op;
  logic [63:0] iow_out;
  logic [37:0] iow_line[64];
  logic [511:0] amo_out;
  logic [37:0] amo_line[512];

  logic [37:0] req_line;

  assign req_line = xbar_req_addr[CL2_PA_W-1:CL2_OFFSET_W];

  function automatic logic [2:0] meet_of(input logic [37:0] line);
    logic [2:0] meet;
    meet = MEET_NONE;
    for (int idx = 0; idx < 32; idx++)
    if (fill_out[idx] && fill_line[idx] == line) meet = MEET_FILL;
    for (int idx = 0; idx < VICTIMS; idx++)
    if (vic_valid[idx] && vic_line_flat[idx*CL2_LA_W+:CL2_LA_W] == line) meet = MEET_VICTIM;
    if (mnt_out && mnt_line == line) meet = MEET_MAINT;
    for (int idx = 0; idx < 64; idx++)
    if (iow_out[idx] && iow_line[idx] == line) meet = MEET_IO_WRITE;
    for (int idx = 0; idx < 512; idx++) if (amo_out[idx] && amo_line[idx] == line) meet = MEET_AMO;
    return meet;
  endfunction

  covergroup cg_bank_collide with function sample (logic [2:0] op, logic [2:0] meet);
    cp_op: coverpoint op {
      bins read_shared = {CL2_BOP_READ_SHARED};
      bins read_unique = {CL2_BOP_READ_UNIQUE};
      bins clean_unique = {CL2_BOP_CLEAN_UNIQUE};
      bins amo = {CL2_BOP_AMO};
      bins io_read = {CL2_BOP_IO_READ};
      bins io_write = {CL2_BOP_IO_WRITE};
      bins io_merge = {CL2_BOP_IO_MERGE};
      bins prefetch = {CL2_BOP_PREFETCH};
    }
    cp_meet: coverpoint meet {
      bins fill = {MEET_FILL};
      bins victim = {MEET_VICTIM};
      bins maint = {MEET_MAINT};
      bins io_write = {MEET_IO_WRITE};
      bins amo = {MEET_AMO};
    }
    x_op_meet: cross cp_op, cp_meet;
  endgroup

  cg_bank_collide u_collide = new();

  logic [8:0] rsp_key_d;
  logic [8:0] rsp_key_c;
  logic [8:0] req_key;

  assign rsp_key_d = {bank_rspd_dest[2:0], bank_rspd_txn};
  assign rsp_key_c = {bank_rspc_dest[2:0], bank_rspc_txn};
  assign req_key   = {xbar_req_src[2:0], xbar_req_txn};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_out <= '0;
      mnt_out  <= 1'b0;
      iow_out  <= '0;
      amo_out  <= '0;
    end else begin
      if (xbar_req_valid) u_collide.sample(xbar_req_opcode, meet_of(req_line));
      if (bank_ar_valid && axm_ar_ready) begin
        fill_out[bank_ar_mshr]  <= 1'b1;
        fill_line[bank_ar_mshr] <= bank_ar_line;
      end
      if (axm_r_valid && axm_r_last) fill_out[axm_r_mshr] <= 1'b0;
      if (mnt_req_valid && bank_mnt_take) begin
        mnt_out  <= mnt_req_op == CL2_MOP_CLEAN_ADDR || mnt_req_op == CL2_MOP_CLEAN_INV_ADDR;
        mnt_line <= mnt_req_line;
      end
      if (bank_mnt_done) mnt_out <= 1'b0;
      if (xbar_req_valid && xbar_req_src == CL2_SRC_IO &&
          (xbar_req_opcode == CL2_BOP_IO_WRITE || xbar_req_opcode == CL2_BOP_IO_MERGE)) begin
        iow_out[xbar_req_txn]  <= 1'b1;
        iow_line[xbar_req_txn] <= req_line;
      end
      if (bank_rspc_valid && bank_rspc_dest == CL2_SRC_IO && bank_rspc_opcode == CL2_RSP_IO_DONE)
        iow_out[bank_rspc_txn] <= 1'b0;
      if (xbar_req_valid && xbar_req_src < CL2_SRC_IO && xbar_req_opcode == CL2_BOP_AMO) begin
        amo_out[req_key]  <= 1'b1;
        amo_line[req_key] <= req_line;
      end
      if (bank_rspd_valid && bank_rspd_dest < CL2_SRC_IO && bank_rspd_opcode == CL2_RSP_AMO_RESULT)
        amo_out[rsp_key_d] <= 1'b0;
      if (bank_rspc_valid && bank_rspc_dest < CL2_SRC_IO && bank_rspc_opcode == CL2_RSP_AMO_RESULT)
        amo_out[rsp_key_c] <= 1'b0;
    end
  end

  // RESPONSES AND ERRORS
  covergroup cg_bank_rsp with function sample (logic [2:0] op, logic [1:0] status);
    cp_rsp: coverpoint op {
      bins data_shared = {CL2_RSP_DATA_SHARED};
      bins data_unique = {CL2_RSP_DATA_UNIQUE};
      bins amo_result = {CL2_RSP_AMO_RESULT};
      bins io_data = {CL2_RSP_IO_DATA};
      bins io_done = {CL2_RSP_IO_DONE};
    }
    cp_status: coverpoint status {
      bins okay = {CL2_STATUS_OKAY};
      bins bus_err = {CL2_STATUS_BUS_ERR};
      bins ecc_err = {CL2_STATUS_ECC_ERR};
      bins unsupp_or_decerr = {CL2_STATUS_UNSUPP};
    }
    x_rsp_status: cross cp_rsp, cp_status{
      // Code 3 is UNSUPP on an AmoResult and DEC_ERR on an I/O answer. A
      // read or upgrade of a core never carries it.
      ignore_bins data_shared_3 = binsof (cp_rsp.data_shared) && binsof (cp_status.unsupp_or_decerr);
      ignore_bins data_unique_3 = binsof (cp_rsp.data_unique) && binsof (cp_status.unsupp_or_decerr);
    }
  endgroup

  // Fill errors by the kind of request that allocated the MSHR
  covergroup cg_bank_fill_err with function sample (logic dec, logic [2:0] kind);
    cp_resp: coverpoint dec {bins slverr = {0}; bins decerr = {1};}
    cp_kind: coverpoint kind {
      bins core_read = {FILL_CORE_READ};
      bins amo = {FILL_AMO};
      bins io_read = {FILL_IO_READ};
      bins io_write = {FILL_IO_WRITE};
      bins prefetch = {FILL_PREFETCH};
    }
    x_resp_kind: cross cp_resp, cp_kind;
  endgroup

  covergroup cg_bank_ecc with function sample (logic victim, logic uncorr);
    cp_path: coverpoint victim {bins hit = {0}; bins victim = {1};}
    cp_kind: coverpoint uncorr {bins corrected = {0}; bins uncorrectable = {1};}
    x_path_kind: cross cp_path, cp_kind;
  endgroup

  covergroup cg_bank_mnt_end with function sample (logic [2:0] op, logic [1:0] status);
    cp_op: coverpoint op {
      bins clean_addr = {CL2_MOP_CLEAN_ADDR};
      bins clean_inv_addr = {CL2_MOP_CLEAN_INV_ADDR};
      bins clean_way = {CL2_MOP_CLEAN_WAY};
      bins clean_inv_way = {CL2_MOP_CLEAN_INV_WAY};
    }
    // The bank ends an operation with OKAY or ECC_ERR. A failed write makes
    // it BUS_ERR in the maintenance unit through the write fence, which
    // cg_mnt_fence counts.
    cp_status: coverpoint status {
      bins okay = {CL2_STATUS_OKAY};
      bins ecc_err = {CL2_STATUS_ECC_ERR};
      ignore_bins bus_err = {CL2_STATUS_BUS_ERR};
    }
    x_op_status: cross cp_op, cp_status;
  endgroup

  cg_bank_rsp u_rsp = new();
  cg_bank_fill_err u_fill_err = new();
  cg_bank_ecc u_ecc = new();
  cg_bank_mnt_end u_mnt_end = new();

  logic [2:0] mshr_kind[32];
  logic [2:0] p0_kind;
  logic mnt_run;

  always_comb begin
    if (p0_src == CL2_SRC_PF) p0_kind = FILL_PREFETCH;
    // The P0 opcode is the REQ code, the low bits of the bank operation.
    else if (p0_src == CL2_SRC_IO)
      p0_kind = (p0_opcode == CL2_REQ_READ_SHARED) ? FILL_IO_READ : FILL_IO_WRITE;
    else if (p0_opcode == CL2_REQ_AMO) p0_kind = FILL_AMO;
    else p0_kind = FILL_CORE_READ;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mnt_run <= 1'b0;
    end else begin
      if (p0_alloc) mshr_kind[p0_alloc_mshr] <= p0_kind;
      if (axm_r_valid && axm_r_err) u_fill_err.sample(axm_r_dec, mshr_kind[axm_r_mshr]);
      if (bank_rspd_valid && bank_rspd_last && bank_rspd_opcode != CL2_RSP_UPGRADE_ACK &&
          bank_rspd_opcode != CL2_RSP_WB_ACK)
        u_rsp.sample(bank_rspd_opcode, bank_rspd_status);
      if (bank_rspc_valid && bank_rspc_opcode != CL2_RSP_UPGRADE_ACK && bank_rspc_opcode != CL2_RSP_WB_ACK)
        u_rsp.sample(bank_rspc_opcode, bank_rspc_status);
      if (ecc_hit_v) u_ecc.sample(1'b0, ecc_hit_uncorr);
      if (ecc_vic_v) u_ecc.sample(1'b1, ecc_vic_uncorr);
      if (mnt_req_valid && bank_mnt_take) begin
        mnt_op  <= mnt_req_op;
        mnt_run <= mnt_req_op <= CL2_MOP_CLEAN_INV_WAY;
      end
      if (bank_mnt_done && mnt_run) begin
        u_mnt_end.sample(mnt_op, bank_mnt_status);
        mnt_run <= 1'b0;
      end
    end
  end

  // RESOURCES AT THEIR LIMITS
  logic core_rsp_full;
  logic io_rsp_full;

  always_comb begin
    core_rsp_full = 1'b0;
    for (int dest = 0; dest < CL2_NCORE; dest++)
    if (rsp_avail_flat[dest*3+:3] == 3'd0) core_rsp_full = 1'b1;
    io_rsp_full = rsp_avail_flat[CL2_SRC_IO*3+:3] == 3'd0;
  end

  covergroup cg_bank_limits with function sample (
      logic mshrs, logic victims, logic trackers, logic wb_slots, logic core_rsp, logic io_rsp
  );
    cp_mshrs_full: coverpoint mshrs {bins full = {1};}
    cp_victims_full: coverpoint victims {bins full = {1};}
    cp_trackers_full: coverpoint trackers {bins full = {1};}
    cp_wb_slots_full: coverpoint wb_slots {bins full = {1};}
    cp_core_rsp_slots_full: coverpoint core_rsp {bins full = {1};}
    cp_io_rsp_slots_full: coverpoint io_rsp {bins full = {1};}
  endgroup

  cg_bank_limits u_limits = new();

  always @(posedge clk) begin
    if (rst_n && init_done)
      u_limits.sample(bank_mshr_used >= 6'(MSHRS), &vic_valid, &trk_reserved,
                      bank_srsp_ready != 8'hff, core_rsp_full, io_rsp_full);
  end

  // ERROR LOG EVENTS
  // Each error kind on the bank port that reports it. A kind reported on a
  // port that never carries it falls in no bin.
  localparam logic [2:0] EVT_NONE = 3'd0;
  localparam logic [2:0] EVT_ARRAY_CORR = 3'd1;
  localparam logic [2:0] EVT_ARRAY_UNCORR = 3'd2;
  localparam logic [2:0] EVT_FILL_BUS = 3'd3;
  localparam logic [2:0] EVT_PROTOCOL = 3'd4;
  localparam logic [2:0] EVT_VICTIM_CORR = 3'd5;
  localparam logic [2:0] EVT_VICTIM_UNCORR = 3'd6;

  function automatic logic [2:0] err_event(input int port, input logic [2:0] kind);
    logic corr;
    logic uncorr;
    corr   = kind == CL2_ERR_ECC_CORR;
    uncorr = kind == CL2_ERR_ECC_UNCORR;
    if (port == 0 && corr) return EVT_ARRAY_CORR;
    if (port == 0 && uncorr) return EVT_ARRAY_UNCORR;
    if (port == 1 && kind == CL2_ERR_FILL_BUS) return EVT_FILL_BUS;
    if (port == 2 && kind == CL2_ERR_PROTOCOL) return EVT_PROTOCOL;
    if (port == 3 && corr) return EVT_VICTIM_CORR;
    if (port == 3 && uncorr) return EVT_VICTIM_UNCORR;
    return EVT_NONE;
  endfunction

  covergroup cg_bank_err_event with function sample (logic [2:0] evt);
    cp_event: coverpoint evt {
      bins array_corrected = {EVT_ARRAY_CORR};
      bins array_uncorrectable = {EVT_ARRAY_UNCORR};
      bins fill_bus = {EVT_FILL_BUS};
      // Only an L1 that breaks the protocol causes one, and every L1 agent
      // of the testbenches is compliant.
      ignore_bins protocol = {EVT_PROTOCOL};
      bins victim_ram_corrected = {EVT_VICTIM_CORR};
      bins victim_ram_uncorrectable = {EVT_VICTIM_UNCORR};
    }
  endgroup

  cg_bank_err_event u_err_event = new();

  always @(posedge clk) begin
    if (rst_n)
      for (int port = 0; port < 4; port++)
      if (bank_err_valid[port]) u_err_event.sample(err_event(port, bank_err_type[port*3+:3]));
  end

  // RESET IN MID-TRAFFIC
  // The state of the last cycle before reset is kept in flops without
  // reset and sampled in the first cycle of reset.
  logic rst_q;
  logic [7:0] busy_q;
  logic [7:0] busy;

  assign busy = {
    bank_aw_valid || bank_w_valid,
    |fill_out,
    |wb_busy,
    |snp_out,
    |trk_reserved,
    |vic_valid,
    |mshr_valid,
    xbar_req_valid
  };

  covergroup cg_bank_reset with function sample (logic [7:0] unit_busy);
    cp_request: coverpoint unit_busy[0] {bins busy = {1};}
    cp_mshrs: coverpoint unit_busy[1] {bins busy = {1};}
    cp_victims: coverpoint unit_busy[2] {bins busy = {1};}
    cp_trackers: coverpoint unit_busy[3] {bins busy = {1};}
    cp_snoops: coverpoint unit_busy[4] {bins busy = {1};}
    cp_wb_slots: coverpoint unit_busy[5] {bins busy = {1};}
    cp_fills: coverpoint unit_busy[6] {bins busy = {1};}
    cp_writes: coverpoint unit_busy[7] {bins busy = {1};}
  endgroup

  cg_bank_reset u_reset = new();

  initial rst_q = 1'b0;

  always @(posedge clk) begin
    rst_q  <= rst_n;
    busy_q <= rst_n ? busy : 8'd0;
    if (rst_q && !rst_n) u_reset.sample(busy_q);
  end

endmodule

bind cl2_bank cl2_bank_cov #(
    .MSHRS   (MSHRS),
    .TRACKERS(CL2_TRACKERS),
    .VICTIMS (CL2_VICTIMS)
) u_cl2_bank_cov (
    .clk              (clk),
    .rst_n            (rst_n),
    .init_done        (bank_init_done),
    .xbar_req_valid   (xbar_req_valid),
    .xbar_req_src     (xbar_req_src),
    .xbar_req_opcode  (xbar_req_opcode),
    .xbar_req_addr    (xbar_req_addr),
    .xbar_req_txn     (xbar_req_txn),
    .xbar_req_amo_op  (xbar_req_amo_op),
    .xbar_req_amo_size(xbar_req_amo_size),
    .bank_rspd_valid  (bank_rspd_valid),
    .bank_rspd_dest   (bank_rspd_dest),
    .bank_rspd_opcode (bank_rspd_opcode),
    .bank_rspd_status (bank_rspd_status),
    .bank_rspd_txn    (bank_rspd_txn),
    .bank_rspd_last   (bank_rspd_last),
    .bank_rspc_valid  (bank_rspc_valid),
    .bank_rspc_dest   (bank_rspc_dest),
    .bank_rspc_opcode (bank_rspc_opcode),
    .bank_rspc_status (bank_rspc_status),
    .bank_rspc_txn    (bank_rspc_txn),
    .bank_snp_valid   (bank_snp_valid),
    .bank_snp_core    (bank_snp_core),
    .bank_snp_opcode  (bank_snp_opcode),
    .bank_snp_addr    (bank_snp_addr),
    .bank_snp_stag    (bank_snp_stag),
    .xbar_snp_ready   (xbar_snp_ready),
    .bank_srsp_ready  (bank_srsp_ready),
    .xbar_srsp_valid  (xbar_srsp_valid),
    .xbar_srsp_core   (xbar_srsp_core),
    .xbar_srsp_opcode (xbar_srsp_opcode),
    .xbar_srsp_addr   (xbar_srsp_addr),
    .xbar_srsp_stag   (xbar_srsp_stag),
    .xbar_srsp_last   (xbar_srsp_last),
    .bank_ar_valid    (bank_ar_valid),
    .bank_ar_line     (bank_ar_line),
    .bank_ar_mshr     (bank_ar_mshr),
    .axm_ar_ready     (axm_ar_ready),
    .axm_r_valid      (axm_r_valid),
    .axm_r_mshr       (axm_r_mshr),
    .axm_r_last       (axm_r_last),
    .axm_r_err        (axm_r_err),
    .axm_r_dec        (axm_r_dec),
    .bank_aw_valid    (bank_aw_valid),
    .bank_w_valid     (bank_w_valid),
    .mnt_req_valid    (mnt_req_valid),
    .mnt_req_op       (mnt_req_op),
    .mnt_req_line     (mnt_req_line),
    .bank_mnt_take    (bank_mnt_take),
    .bank_mnt_done    (bank_mnt_done),
    .bank_mnt_status  (bank_mnt_status),
    .bank_mshr_used   (bank_mshr_used),
    .p0_alloc         (u_pipe.pipe_p0_alloc),
    .p0_alloc_mshr    (u_pipe.pipe_p0_alloc_mshr),
    .p0_opcode        (u_pipe.pipe_p0_opcode),
    .p0_src           (u_pipe.pipe_p0_src),
    .p4_req_v         (u_pipe.u_decide.req_v_p4),
    .p4_req_new       (u_pipe.u_decide.req_new_p4),
    .p4_opcode        (u_pipe.u_decide.req_opcode_p4),
    .p4_src           (u_pipe.u_decide.req_src_p4),
    .p4_io            (u_pipe.u_decide.req_io_p4),
    .p4_pf            (u_pipe.u_decide.req_pf_p4),
    .p4_hit           (u_pipe.u_decide.hit_p4),
    .p4_dir           (u_pipe.u_decide.hdir_p4),
    .p4_busy          (u_pipe.u_decide.busy_p4),
    .p4_vic_hit       (u_pipe.u_decide.vic_hit_p4),
    .vic_valid        (u_victim.vic_valid),
    .vic_line_flat    (u_victim.vic_line_flat),
    .trk_reserved     (trk_reserved),
    .rsp_avail_flat   (arb_rsp_avail_flat),
    .mshr_valid       (mshr_valid),
    .wb_busy          (u_wbslot.busy_q),
    .ecc_hit_v        (u_pipe.pipe_cap_ecc_v),
    .ecc_hit_uncorr   (u_pipe.pipe_cap_ecc_uncorr),
    .ecc_vic_v        (u_victim.vic_ecc_v),
    .ecc_vic_uncorr   (u_victim.vic_ecc_uncorr),
    .bank_err_valid   (bank_err_valid),
    .bank_err_type    (bank_err_type)
);
