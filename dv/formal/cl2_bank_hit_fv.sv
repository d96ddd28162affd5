module cl2_bank_hit_fv #(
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
  wire         bank_req_open;
  wire [  9:0] bank_src_ok;
  reg          xbar_req_valid;
  reg  [  3:0] xbar_req_src;
  reg  [  2:0] xbar_req_opcode;
  reg  [ 43:0] xbar_req_addr;
  reg  [  5:0] xbar_req_txn;
  reg  [  3:0] xbar_req_amo_op;
  reg          xbar_req_amo_size;
  reg  [ 63:0] xbar_req_amo_data;
  wire         bank_rspd_valid;
  wire [  3:0] bank_rspd_dest;
  wire [  2:0] bank_rspd_opcode;
  wire [  1:0] bank_rspd_status;
  wire [  5:0] bank_rspd_txn;
  wire [  6:0] bank_rspd_ctag;
  wire         bank_rspd_half;
  wire         bank_rspd_last;
  wire [255:0] bank_rspd_data;
  wire         bank_rspc_valid;
  wire [  3:0] bank_rspc_dest;
  wire [  2:0] bank_rspc_opcode;
  wire [  1:0] bank_rspc_status;
  wire [  5:0] bank_rspc_txn;
  wire [  6:0] bank_rspc_ctag;
  wire         bank_snp_valid;
  wire [  2:0] bank_snp_core;
  wire [  0:0] bank_snp_opcode;
  wire [ 37:0] bank_snp_addr;
  wire [  7:0] bank_snp_stag;
  wire [  7:0] bank_srsp_ready;
  wire         bank_ar_valid;
  wire [ 37:0] bank_ar_line;
  wire         bank_ar_half;
  wire [  4:0] bank_ar_mshr;
  wire         bank_aw_valid;
  wire [ 37:0] bank_aw_line;
  wire         bank_w_valid;
  wire [255:0] bank_w_data;
  wire         bank_w_last;
  wire         bank_init_done;
  wire [  3:0] bank_err_valid;
  wire [ 11:0] bank_err_type;
  wire [151:0] bank_err_line;
  wire [ 31:0] bank_err_syndrome;
  wire         bank_scrub_pass;
  wire [ 12:0] bank_perf_event;
  wire         bank_mnt_take;
  wire         bank_mnt_done;
  wire [  1:0] bank_mnt_status;
  wire         bank_miss_valid;
  wire [  2:0] bank_miss_core;
  wire [ 37:0] bank_miss_line;
  wire [  5:0] bank_mshr_used;

  wire [  1:0] rsp_owed;
  wire [  1:0] wback_owed;
  wire         srsp_last;
  wire [  7:0] srsp_stag;
  reg          r_half;
  wire         r_last;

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
      .mnt_req_valid     (1'b0),
      .mnt_req_op        (3'd0),
      .mnt_req_line      (38'd0),
      .mnt_req_set       ({$clog2(SETS) {1'b0}}),
      .mnt_req_way       (4'd0),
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

  // RESPONSE QUEUE SLOTS
  // A slot is freed only after a message to that core has been sent.
  reg [1:0] owed0_q;
  reg [1:0] owed1_q;
  reg [1:0] wback0_q;
  reg [1:0] wback1_q;
  assign rsp_owed = {owed1_q != 2'd0, owed0_q != 2'd0};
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
          wback0_q,
          1'b0,
          ctl_wback && (bank_rspc_dest == 4'd0),
          wback_free[0] && wback_owed[0]
      );
      owed1_q <= owed_next(
          owed1_q,
          data_end && (bank_rspd_dest == 4'd1),
          ctl_slot && (bank_rspc_dest == 4'd1),
          rsp_free[1] && rsp_owed[1]
      );
      wback1_q <= owed_next(
          wback1_q,
          1'b0,
          ctl_wback && (bank_rspc_dest == 4'd1),
          wback_free[1] && wback_owed[1]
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

  // DATA PORT
  // At most one source drives the data port in a cycle.
  wire [3:0] port_users = {
    u_bank.u_rsp.beat0, u_bank.u_rsp.b1_v_q, u_bank.mshr_fwd_go, u_bank.mrg_amo_v
  };

  always @(posedge clk) begin
    if (rst_n) begin
      port_one_user : assert ((port_users & (port_users - 4'd1)) == 4'd0);
    end
  end

  // DIRECTORY OWNERSHIP
  // Every directory row written has no way with both an owner and sharers.
  wire dir_we = u_bank.u_pipe.u_rows.dir_we_p4;
  wire [16*CL2_DIR_W-1:0] dir_row = u_bank.u_pipe.u_rows.dir_wrow_p4;
  reg dir_ok;
  integer w;

  always @(*) begin
    dir_ok = 1'b1;
    for (w = 0; w < 16; w = w + 1) begin
      if (dir_row[w*CL2_DIR_W+CL2_DIR_OWNER_V] &&
          (dir_row[w*CL2_DIR_W+CL2_DIR_SHARER_LSB+:CL2_NCORE] != 8'd0)) begin
        dir_ok = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && dir_we) begin
      dir_row_exclusive : assert (dir_ok);
    end
  end

  // SNOOP TABLE
  // A valid entry's pending snoop to a core clears only when it is sent or
  // the entry is set up anew, and an entry frees only after every target
  // was sent its snoop and answered it. Only the MSHR entries in use and the
  // victim entries are followed.
  wire [39:0] snp_valid = u_bank.u_snoop.valid_q;
  wire snp_send = u_bank.u_snoop.send;
  wire [5:0] snp_send_idx = u_bank.u_snoop.cand_idx_q;
  wire [7:0] snp_send_bit = 8'd1 << u_bank.u_snoop.send_core;
  wire snp_new = u_bank.u_snoop.pipe_p4_snp_new;
  wire [5:0] snp_new_idx = u_bank.u_snoop.pipe_p4_snp_idx;
  wire [7:0] snp_new_targets = u_bank.u_snoop.pipe_p4_snp_targets;
  wire snp_close = u_bank.u_snoop.pipe_p4_snp_close;
  wire [5:0] snp_close_idx = u_bank.u_snoop.pipe_p4_snp_close_idx;
  wire [7:0] snp_close_bit = 8'd1 << u_bank.u_snoop.pipe_p4_core;
  reg [39:0] snp_valid_q;
  reg [319:0] snp_pend_q;
  reg [319:0] snp_fall_ok_q;
  reg [319:0] snp_targets_q;
  reg [319:0] snp_sent_q;
  reg [319:0] snp_answered_q;
  reg [319:0] snp_pend;
  reg snp_pend_ok;
  reg snp_end_ok;
  integer e;

  always @(*) begin
    snp_pend_ok = 1'b1;
    snp_end_ok  = 1'b1;
    for (e = 0; e < 40; e = e + 1) begin
      snp_pend[e*8+:8] = u_bank.u_snoop.pending_q[e];
      if ((e < MSHRS) || (e >= 32)) begin
        if (snp_valid_q[e] && ((snp_pend_q[e*8+:8] & ~snp_pend[e*8+:8] &
            ~snp_fall_ok_q[e*8+:8]) != 8'd0)) begin
          snp_pend_ok = 1'b0;
        end
        if (snp_valid_q[e] && !snp_valid[e] && ((snp_sent_q[e*8+:8] != snp_targets_q[e*8+:8]) ||
            (snp_answered_q[e*8+:8] != snp_targets_q[e*8+:8]))) begin
          snp_end_ok = 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      snp_valid_q <= 40'd0;
    end else begin
      snp_valid_q <= snp_valid;
    end
    snp_pend_q <= snp_pend;
    for (e = 0; e < 40; e = e + 1) begin
      snp_fall_ok_q[e*8+:8] <= ((snp_send && (snp_send_idx == e[5:0])) ? snp_send_bit : 8'd0) |
          ((snp_new && (snp_new_idx == e[5:0])) ? 8'hff : 8'd0);
      if (snp_send && (snp_send_idx == e[5:0])) begin
        snp_sent_q[e*8+:8] <= snp_sent_q[e*8+:8] | snp_send_bit;
      end
      if (snp_close && (snp_close_idx == e[5:0])) begin
        snp_answered_q[e*8+:8] <= snp_answered_q[e*8+:8] | snp_close_bit;
      end
      if (snp_new && (snp_new_idx == e[5:0])) begin
        snp_targets_q[e*8+:8]  <= snp_new_targets;
        snp_sent_q[e*8+:8]     <= 8'd0;
        snp_answered_q[e*8+:8] <= 8'd0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      snoop_pending_sent : assert (snp_pend_ok);
      snoop_entry_answered : assert (snp_end_ok);
    end
  end

  // MSHR CHAINS
  // A waiting entry names a live predecessor other than itself, and no two
  // waiting entries name the same one. Each retirement therefore wakes at
  // most one entry, and every waiter is woken once, when its predecessor
  // retires.
  wire [MSHRS-1:0] mshr_valid = u_bank.u_mshr.valid_q;
  wire [MSHRS-1:0] mshr_waiting = u_bank.u_mshr.valid_q & u_bank.u_mshr.wait_m_q;
  wire [MSHRS*5-1:0] mshr_pred_flat = u_bank.u_mshr.wait_mi_flat;
  wire [MSHRS-1:0] mshr_wake = u_bank.u_mshr.wake_pred;
  reg chain_live;
  reg chain_unique;
  integer j;
  integer m;

  always @(*) begin
    chain_live   = 1'b1;
    chain_unique = 1'b1;
    for (j = 0; j < MSHRS; j = j + 1) begin
      if (mshr_waiting[j]) begin
        if ((mshr_pred_flat[j*5+:5] >= MSHRS) || (mshr_pred_flat[j*5+:5] == j[4:0]) ||
            !mshr_valid[mshr_pred_flat[j*5+:5]]) begin
          chain_live = 1'b0;
        end
        for (m = j + 1; m < MSHRS; m = m + 1) begin
          if (mshr_waiting[m] && (mshr_pred_flat[m*5+:5] == mshr_pred_flat[j*5+:5])) begin
            chain_unique = 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      chain_pred_live : assert (chain_live);
      chain_pred_unique : assert (chain_unique);
      chain_one_wake : assert ((mshr_wake & (mshr_wake - 1'b1)) == {MSHRS{1'b0}});
    end
  end

  // REACHABILITY
  // The reach tasks run on the bit-level engine, which has no cover mode.
  // Each keeps one negated target as its only assertion and turns the other
  // assertions into assumptions, so its counterexample is the witness.
`ifdef CL2_FV_REACH
  always @(posedge clk) begin
    if (rst_n) begin
      reach_first_beat : assert (!due_v_q[0]);
      reach_chain_wake : assert (mshr_wake == {MSHRS{1'b0}});
    end
  end
`endif

endmodule
