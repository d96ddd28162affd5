module cl2_bank_load_fv #(
    parameter integer SETS = 2,
    parameter integer HAS_ECC = 1,
    parameter integer HAS_ATOMICS = 1,
    parameter integer MSHRS = 32
) (
    input wire clk,

    // CORE REQUESTS, CORES 0 AND 1
    input wire        req_valid,
    input wire        req_core,
    input wire [ 1:0] req_opcode,
    input wire [43:0] req_addr,
    input wire [ 5:0] req_txn,
    input wire [ 3:0] req_amo_op,
    input wire        req_amo_size,
    input wire [63:0] req_amo_data,

    // MAINTENANCE PORT
    input wire                    mnt_valid,
    input wire [             2:0] mnt_op,
    input wire [            37:0] mnt_line,
    input wire [$clog2(SETS)-1:0] mnt_set,
    input wire [             3:0] mnt_way,

    // L1 SIDE
    input wire [  1:0] rsp_free,
    input wire [  1:0] wback_free,
    input wire [  7:0] snp_ready,
    input wire         srsp_valid,
    input wire         srsp_core,
    input wire [  2:0] srsp_opcode,
    input wire [ 37:0] srsp_addr,
    input wire [  5:0] srsp_txn,
    input wire [255:0] srsp_data,
    input wire [  1:0] ack_valid,
    input wire [  4:0] ack_tracker0,
    input wire [  4:0] ack_tracker1,

    // MEMORY SIDE
    input wire         ar_ready,
    input wire         r_valid,
    input wire [  4:0] r_mshr,
    input wire         r_err,
    input wire [255:0] r_data,
    input wire         aw_ready,
    input wire         w_ready
);

  /* verilator lint_off UNUSEDPARAM */
  localparam integer BANKS = 1;
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // RESET
  // Reset is asserted in the first cycle only.
  reg  started = 1'b0;
  wire rst_n = started;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // BANK
  wire                    bank_req_open;
  wire [             9:0] bank_src_ok;
  reg                     xbar_req_valid;
  reg  [             3:0] xbar_req_src;
  reg  [             2:0] xbar_req_opcode;
  reg  [            43:0] xbar_req_addr;
  reg  [             5:0] xbar_req_txn;
  reg  [             3:0] xbar_req_amo_op;
  reg                     xbar_req_amo_size;
  reg  [            63:0] xbar_req_amo_data;
  wire                    bank_rspd_valid;
  wire [             3:0] bank_rspd_dest;
  wire [             2:0] bank_rspd_opcode;
  wire [             1:0] bank_rspd_status;
  wire [             5:0] bank_rspd_txn;
  wire [             6:0] bank_rspd_ctag;
  wire                    bank_rspd_half;
  wire                    bank_rspd_last;
  wire [           255:0] bank_rspd_data;
  wire                    bank_rspc_valid;
  wire [             3:0] bank_rspc_dest;
  wire [             2:0] bank_rspc_opcode;
  wire [             1:0] bank_rspc_status;
  wire [             5:0] bank_rspc_txn;
  wire [             6:0] bank_rspc_ctag;
  wire                    bank_snp_valid;
  wire [             2:0] bank_snp_core;
  wire [             0:0] bank_snp_opcode;
  wire [            37:0] bank_snp_addr;
  wire [             7:0] bank_snp_stag;
  wire [             7:0] bank_srsp_ready;
  wire                    bank_ar_valid;
  wire [            37:0] bank_ar_line;
  wire                    bank_ar_half;
  wire [             4:0] bank_ar_mshr;
  wire                    bank_aw_valid;
  wire [            37:0] bank_aw_line;
  wire                    bank_w_valid;
  wire [           255:0] bank_w_data;
  wire                    bank_w_last;
  wire                    bank_init_done;
  wire [             3:0] bank_err_valid;
  wire [            11:0] bank_err_type;
  wire [           151:0] bank_err_line;
  wire [            31:0] bank_err_syndrome;
  wire                    bank_scrub_pass;
  wire [            12:0] bank_perf_event;
  wire                    bank_mnt_take;
  wire                    bank_mnt_done;
  wire [             1:0] bank_mnt_status;
  wire                    bank_miss_valid;
  wire [             2:0] bank_miss_core;
  wire [            37:0] bank_miss_line;
  wire [             5:0] bank_mshr_used;

  wire [             1:0] rsp_owed;
  wire [             1:0] wback_owed;
  wire                    srsp_last;
  wire [             7:0] srsp_stag;
  reg                     r_half;
  wire                    r_last;

  reg                     mnt_v_q;
  reg  [             2:0] mnt_op_q;
  reg  [            37:0] mnt_line_q;
  reg  [$clog2(SETS)-1:0] mnt_set_q;
  reg  [             3:0] mnt_way_q;

  cl2_bank #(
      .BANKS      (BANKS),
      .SETS       (SETS),
      .HAS_ECC    (HAS_ECC),
      .HAS_ATOMICS(HAS_ATOMICS),
      .MSHRS      (MSHRS)
  ) u_bank (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_bank_id       (2'd0),
      .bank_req_open     (bank_req_open),
      .bank_src_ok       (bank_src_ok),
      .xbar_req_valid    (xbar_req_valid),
      .xbar_req_src      (xbar_req_src),
      .xbar_req_opcode   (xbar_req_opcode),
      .xbar_req_addr     (xbar_req_addr),
      .xbar_req_txn      (xbar_req_txn),
      .xbar_req_amo_op   (xbar_req_amo_op),
      .xbar_req_amo_size (xbar_req_amo_size),
      .xbar_req_amo_data (xbar_req_amo_data),
      .xbar_req_wdata    (512'd0),
      .xbar_req_wstrb    (64'd0),
      .bank_rspd_valid   (bank_rspd_valid),
      .bank_rspd_dest    (bank_rspd_dest),
      .bank_rspd_opcode  (bank_rspd_opcode),
      .bank_rspd_status  (bank_rspd_status),
      .bank_rspd_txn     (bank_rspd_txn),
      .bank_rspd_ctag    (bank_rspd_ctag),
      .bank_rspd_half    (bank_rspd_half),
      .bank_rspd_last    (bank_rspd_last),
      .bank_rspd_data    (bank_rspd_data),
      .bank_rspc_valid   (bank_rspc_valid),
      .bank_rspc_dest    (bank_rspc_dest),
      .bank_rspc_opcode  (bank_rspc_opcode),
      .bank_rspc_status  (bank_rspc_status),
      .bank_rspc_txn     (bank_rspc_txn),
      .bank_rspc_ctag    (bank_rspc_ctag),
      .xbar_rsp_free     ({8'd0, rsp_free & rsp_owed}),
      .xbar_wback_free   ({6'd0, wback_free & wback_owed}),
      .bank_snp_valid    (bank_snp_valid),
      .bank_snp_core     (bank_snp_core),
      .bank_snp_opcode   (bank_snp_opcode),
      .bank_snp_addr     (bank_snp_addr),
      .bank_snp_stag     (bank_snp_stag),
      .xbar_snp_ready    (snp_ready),
      .bank_srsp_ready   (bank_srsp_ready),
      .xbar_srsp_valid   (srsp_valid),
      .xbar_srsp_core    ({2'd0, srsp_core}),
      .xbar_srsp_opcode  (srsp_opcode),
      .xbar_srsp_addr    (srsp_addr),
      .xbar_srsp_stag    (srsp_stag),
      .xbar_srsp_txn     (srsp_txn),
      .xbar_srsp_last    (srsp_last),
      .xbar_srsp_data    (srsp_data),
      .xbar_ack_valid    ({6'd0, ack_valid}),
      .xbar_ack_tracker  ({30'd0, ack_tracker1, ack_tracker0}),
      .bank_ar_valid     (bank_ar_valid),
      .bank_ar_line      (bank_ar_line),
      .bank_ar_half      (bank_ar_half),
      .bank_ar_mshr      (bank_ar_mshr),
      .axm_ar_ready      (ar_ready),
      .axm_r_valid       (r_valid),
      .axm_r_mshr        (r_mshr),
      .axm_r_half        (r_half),
      .axm_r_last        (r_last),
      .axm_r_err         (r_err),
      .axm_r_data        (r_data),
      .bank_aw_valid     (bank_aw_valid),
      .bank_aw_line      (bank_aw_line),
      .axm_aw_ready      (aw_ready),
      .bank_w_valid      (bank_w_valid),
      .bank_w_data       (bank_w_data),
      .bank_w_last       (bank_w_last),
      .axm_w_ready       (w_ready),
      .ctl_part_mask     (144'd0),
      .ctl_mask_write    (1'b0),
      .ctl_scrub_interval(24'd0),
      .bank_init_done    (bank_init_done),
      .bank_err_valid    (bank_err_valid),
      .bank_err_type     (bank_err_type),
      .bank_err_line     (bank_err_line),
      .bank_err_syndrome (bank_err_syndrome),
      .bank_scrub_pass   (bank_scrub_pass),
      .bank_perf_event   (bank_perf_event),
      .mnt_req_valid     (mnt_v_q),
      .mnt_req_op        (mnt_op_q),
      .mnt_req_line      (mnt_line_q),
      .mnt_req_set       (mnt_set_q),
      .mnt_req_way       (mnt_way_q),
      .bank_mnt_take     (bank_mnt_take),
      .bank_mnt_done     (bank_mnt_done),
      .bank_mnt_status   (bank_mnt_status),
      .bank_miss_valid   (bank_miss_valid),
      .bank_miss_core    (bank_miss_core),
      .bank_miss_line    (bank_miss_line),
      .bank_mshr_used    (bank_mshr_used)
  );

  // CROSSBAR GRANT
  // The crossbar registers a grant only for an eligible source in an open
  // read window, never in the cycle its last grant is at P0, and the payload
  // enters P0 in the next cycle.
  wire grant = req_valid && bank_req_open && !xbar_req_valid && bank_src_ok[{3'd0, req_core}];

  always @(posedge clk) begin
    if (!rst_n) begin
      xbar_req_valid <= 1'b0;
    end else begin
      xbar_req_valid <= grant;
    end
    xbar_req_src      <= {3'd0, req_core};
    xbar_req_opcode   <= {1'b0, req_opcode};
    xbar_req_addr     <= req_addr;
    xbar_req_txn      <= req_txn;
    xbar_req_amo_op   <= req_amo_op;
    xbar_req_amo_size <= req_amo_size;
    xbar_req_amo_data <= req_amo_data;
  end

  // MAINTENANCE PORT
  // Sequencer and scrub operations of any kind, line, set and way, offered
  // in any cycle and each held until the bank takes it.
  always @(posedge clk) begin
    if (!rst_n) begin
      mnt_v_q <= 1'b0;
    end else if (!mnt_v_q || bank_mnt_take) begin
      mnt_v_q <= mnt_valid;
    end
    if (!mnt_v_q || bank_mnt_take) begin
      mnt_op_q   <= mnt_op;
      mnt_line_q <= mnt_line;
      mnt_set_q  <= mnt_set;
      mnt_way_q  <= mnt_way;
    end
  end

  always @(*) begin
    assume (mnt_op <= CL2_MOP_SCRUB_WAY);
  end

  // RESPONSE QUEUE SLOTS
  // A slot is freed only after a message to that core has been sent.
  reg [1:0] owed0_q;
  reg [1:0] owed1_q;
  reg [1:0] wback0_q;
  reg [1:0] wback1_q;
  assign rsp_owed   = {owed1_q != 2'd0, owed0_q != 2'd0};
  assign wback_owed = {wback1_q != 2'd0, wback0_q != 2'd0};
  wire data_end = bank_rspd_valid && bank_rspd_last;
  wire ctl_slot = bank_rspc_valid && (bank_rspc_opcode != CL2_RSP_WB_ACK);
  wire ctl_wback = bank_rspc_valid && (bank_rspc_opcode == CL2_RSP_WB_ACK);

  function [1:0] owed_next;
    input [1:0] owed;
    input sent_data;
    input sent_ctl;
    input freed;
    begin
      owed_next = owed + {1'b0, sent_data} + {1'b0, sent_ctl} - {1'b0, freed};
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      owed0_q  <= 2'd0;
      owed1_q  <= 2'd0;
      wback0_q <= 2'd0;
      wback1_q <= 2'd0;
    end else begin
      owed0_q <= owed_next(
          owed0_q,
          data_end && (bank_rspd_dest == 4'd0),
          ctl_slot && (bank_rspc_dest == 4'd0),
          rsp_free[0] && rsp_owed[0]
      );
      wback0_q <= owed_next(
          wback0_q, 1'b0, ctl_wback && (bank_rspc_dest == 4'd0), wback_free[0] && wback_owed[0]
      );
      owed1_q <= owed_next(
          owed1_q,
          data_end && (bank_rspd_dest == 4'd1),
          ctl_slot && (bank_rspc_dest == 4'd1),
          rsp_free[1] && rsp_owed[1]
      );
      wback1_q <= owed_next(
          wback1_q, 1'b0, ctl_wback && (bank_rspc_dest == 4'd1), wback_free[1] && wback_owed[1]
      );
    end
  end

  // COMPACK
  // Every grant with data or UpgradeAck is acknowledged once, by its core,
  // with the tracker from its ctag.
  reg [CL2_TRACKERS-1:0] ack_due_q;
  reg [CL2_TRACKERS-1:0] ack_core_q;
  wire grant_rspd = data_end && (bank_rspd_dest < 4'd2) &&
      ((bank_rspd_opcode == CL2_RSP_DATA_SHARED) || (bank_rspd_opcode == CL2_RSP_DATA_UNIQUE));
  wire grant_rspc = bank_rspc_valid && (bank_rspc_dest < 4'd2) &&
      (bank_rspc_opcode == CL2_RSP_UPGRADE_ACK);
  integer t;

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_due_q <= {CL2_TRACKERS{1'b0}};
    end else begin
      for (t = 0; t < CL2_TRACKERS; t = t + 1) begin
        if ((ack_valid[0] && (ack_tracker0 == t[4:0])) || (ack_valid[1] && (ack_tracker1 == t[4:0])))
          ack_due_q[t] <= 1'b0;
        if (grant_rspd && (bank_rspd_ctag[4:0] == t[4:0])) begin
          ack_due_q[t]  <= 1'b1;
          ack_core_q[t] <= bank_rspd_dest[0];
        end
        if (grant_rspc && (bank_rspc_ctag[4:0] == t[4:0])) begin
          ack_due_q[t]  <= 1'b1;
          ack_core_q[t] <= bank_rspc_dest[0];
        end
      end
    end
  end

  always @(*) begin
    if (ack_valid[0]) begin
      assume (ack_due_q[ack_tracker0] && !ack_core_q[ack_tracker0]);
    end
    if (ack_valid[1]) begin
      assume (ack_due_q[ack_tracker1] && ack_core_q[ack_tracker1]);
    end
    if (ack_valid == 2'b11) begin
      assume (ack_tracker0 != ack_tracker1);
    end
  end

  // SNOOPS AND SNOOP RESPONSES
  // Each core answers its one outstanding snoop with the snoop's tag, and
  // sends WriteBacks and Evicts of any line. A message with data takes two
  // beats in consecutive transfers of its core.
  reg [1:0] snp_out_q;
  reg [1:0] snp_inv_q;
  reg [7:0] snp_stag_q[0:1];
  reg [37:0] snp_line_q[0:1];
  reg [1:0] srsp_mid_q;
  reg [2:0] srsp_mid_op_q[0:1];
  reg [37:0] srsp_mid_addr_q[0:1];
  wire srsp_has_data = (srsp_opcode == CL2_SRSP_INV_DATA) ||
      (srsp_opcode == CL2_SRSP_SHARED_DATA) || (srsp_opcode == CL2_SRSP_WRITEBACK);
  wire srsp_snoop = srsp_opcode < CL2_SRSP_WRITEBACK;
  wire snp_taken = bank_snp_valid && snp_ready[bank_snp_core];

  assign srsp_last = srsp_mid_q[srsp_core] || !srsp_has_data;
  assign srsp_stag = snp_stag_q[srsp_core];

  always @(*) begin
    if (bank_snp_valid) begin
      snoop_core_known : assert (bank_snp_core < 3'd2);
    end
    if (srsp_valid) begin
      assume (srsp_opcode <= CL2_SRSP_EVICT);
      if (srsp_mid_q[srsp_core]) begin
        assume (srsp_opcode == srsp_mid_op_q[srsp_core]);
        assume (srsp_addr == srsp_mid_addr_q[srsp_core]);
      end else begin
        assume (bank_srsp_ready[srsp_core]);
      end
      if (srsp_snoop) begin
        assume (snp_out_q[srsp_core]);
        assume (srsp_addr == snp_line_q[srsp_core]);
        if (snp_inv_q[srsp_core]) begin
          assume ((srsp_opcode == CL2_SRSP_INV) || (srsp_opcode == CL2_SRSP_INV_DATA));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      snp_out_q  <= 2'd0;
      srsp_mid_q <= 2'd0;
    end else begin
      if (srsp_valid && srsp_snoop && srsp_last) begin
        snp_out_q[srsp_core] <= 1'b0;
      end
      if (snp_taken) begin
        snp_out_q[bank_snp_core[0]]  <= 1'b1;
        snp_inv_q[bank_snp_core[0]]  <= bank_snp_opcode[0];
        snp_stag_q[bank_snp_core[0]] <= bank_snp_stag;
        snp_line_q[bank_snp_core[0]] <= bank_snp_addr;
      end
      if (srsp_valid) begin
        srsp_mid_q[srsp_core]      <= !srsp_last;
        srsp_mid_op_q[srsp_core]   <= srsp_opcode;
        srsp_mid_addr_q[srsp_core] <= srsp_addr;
      end
    end
  end

  // MEMORY READS
  // A read returns two beats, critical half first, for an MSHR whose AR was
  // taken. Bursts do not interleave and may have gaps.
  reg [31:0] ar_out_q;
  reg [31:0] ar_half_q;
  reg r_mid_q;
  reg [4:0] r_mid_mshr_q;
  assign r_last = r_mid_q;

  always @(*) begin
    r_half = r_mid_q ? !ar_half_q[r_mid_mshr_q] : ar_half_q[r_mshr];
    if (r_valid) begin
      if (r_mid_q) begin
        assume (r_mshr == r_mid_mshr_q);
      end else begin
        assume (ar_out_q[r_mshr]);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_out_q <= 32'd0;
      r_mid_q  <= 1'b0;
    end else begin
      if (r_valid && r_last) begin
        ar_out_q[r_mshr] <= 1'b0;
      end
      if (bank_ar_valid && ar_ready) begin
        ar_out_q[bank_ar_mshr]  <= 1'b1;
        ar_half_q[bank_ar_mshr] <= bank_ar_half;
      end
      if (r_valid) begin
        r_mid_q      <= !r_last;
        r_mid_mshr_q <= r_mshr;
      end
    end
  end

  // HIT LATENCY
  // A new request decided at P4 as a grant from the data array sends its
  // critical half 8 cycles after P0 (7 with the predicted way's early read)
  // and the other half in the next cycle, with nothing else on the port.
  reg [3:0] p_v_q;
  reg [3:0] p_src_q[0:3];
  reg [5:0] p_txn_q[0:3];
  reg p_crit_q[0:3];
  reg [3:0] due_v_q;  // bit k: a first beat is due k + 1 cycles from now
  reg [3:0] due_src_q[0:3];
  reg [5:0] due_txn_q[0:3];
  reg due_crit_q[0:3];
  reg second_v_q;
  reg [3:0] second_src_q;
  reg [5:0] second_txn_q;
  reg second_crit_q;
  integer k;

  wire hit_p4 = p_v_q[3] && u_bank.u_pipe.dec_data;
  wire early_p4 = u_bank.u_pipe.early_use_p4;
  wire [1:0] due_slot = early_p4 ? 2'd2 : 2'd3;

  always @(posedge clk) begin
    if (!rst_n) begin
      p_v_q      <= 4'd0;
      due_v_q    <= 4'd0;
      second_v_q <= 1'b0;
    end else begin
      p_v_q   <= {p_v_q[2:0], xbar_req_valid};
      due_v_q <= {1'b0, due_v_q[3:1]};
      for (k = 0; k < 3; k = k + 1) begin
        due_src_q[k]  <= due_src_q[k+1];
        due_txn_q[k]  <= due_txn_q[k+1];
        due_crit_q[k] <= due_crit_q[k+1];
      end
      if (hit_p4) begin
        due_v_q[due_slot]    <= 1'b1;
        due_src_q[due_slot]  <= p_src_q[3];
        due_txn_q[due_slot]  <= p_txn_q[3];
        due_crit_q[due_slot] <= p_crit_q[3];
      end
      second_v_q    <= due_v_q[0];
      second_src_q  <= due_src_q[0];
      second_txn_q  <= due_txn_q[0];
      second_crit_q <= due_crit_q[0];
    end
    p_src_q[0]  <= xbar_req_src;
    p_txn_q[0]  <= xbar_req_txn;
    p_crit_q[0] <= xbar_req_addr[5];
    for (k = 1; k < 4; k = k + 1) begin
      p_src_q[k]  <= p_src_q[k-1];
      p_txn_q[k]  <= p_txn_q[k-1];
      p_crit_q[k] <= p_crit_q[k-1];
    end
  end

  wire data_opcode = (bank_rspd_opcode == CL2_RSP_DATA_SHARED) ||
      (bank_rspd_opcode == CL2_RSP_DATA_UNIQUE);

  always @(posedge clk) begin
    if (rst_n) begin
      // every operation issued at P0 reaches P4 four cycles later
      if (p_v_q[3]) begin
        hit_p0_reaches_p4 : assert (u_bank.u_pipe.v_p4 && u_bank.u_pipe.new_p4);
      end
      if (due_v_q[0]) begin
        hit_first_beat : assert (bank_rspd_valid && !bank_rspd_last && data_opcode);
        hit_first_owner : assert (bank_rspd_dest == due_src_q[0] && bank_rspd_txn == due_txn_q[0]);
        hit_first_half : assert (bank_rspd_half == due_crit_q[0]);
      end
      if (second_v_q) begin
        hit_second_beat : assert (bank_rspd_valid && bank_rspd_last && data_opcode);
        hit_second_owner : assert (bank_rspd_dest == second_src_q && bank_rspd_txn == second_txn_q);
        hit_second_half : assert (bank_rspd_half == !second_crit_q);
      end
    end
  end

  // REACHABILITY
  // A maintenance operation is taken while a hit waits for its first beat,
  // and with AMOs built an AmoResult is sent.
`ifdef CL2_FV_REACH
  always @(posedge clk) begin
    if (rst_n) begin
      reach_mnt_hit : assert (!(bank_mnt_take && (due_v_q != 4'd0)));
      reach_amo_result : assert (!u_bank.mrg_amo_v);
    end
  end
`endif

endmodule
