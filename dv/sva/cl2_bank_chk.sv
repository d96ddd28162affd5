// Bound checker for the bank pipeline, arbiter and response output.
module cl2_bank_chk #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512
) (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] cfg_bank_id,
    input logic        init_done,
    input logic        bank_req_open,
    input logic        xbar_req_valid,
    input logic [ 3:0] xbar_req_src,
    input logic [43:0] xbar_req_addr,
    input logic        arb_pick_valid,
    input logic        arb_pick_install,
    input logic        pipe_p0_drop,
    input logic        pipe_dcmd_valid,
    input logic        pipe_dcmd_write,
    input logic        pipe_p4_rspd,
    input logic        pipe_p4_rspd_early,
    input logic        pipe_p4_rspc,
    input logic        pipe_p4_mshr_v,
    input logic [ 4:0] pipe_p4_mshr,
    input logic [37:0] pipe_p4_line,
    input logic        pipe_p4_retire,
    input logic        pipe_p4_wait_mshr,
    input logic        pipe_p4_wait_victim,
    input logic        pipe_p4_wait_way,
    input logic        pipe_p4_replay,
    input logic        pipe_p4_pin,
    input logic        pipe_p4_miss,
    input logic        pipe_p4_snp_new,
    input logic        pipe_p4_vic_alloc,
    input logic [37:0] pipe_p4_vic_line,
    input logic        pipe_p4_srsp_done,
    input logic        pipe_p4_srsp_retry,
    input logic        pipe_p4_merge,
    input logic        pipe_p4_installed,
    input logic        pipe_p4_sent,
    input logic        pipe_p3_ar,
    input logic [37:0] pipe_p3_ar_line,
    input logic        pipe_proto_err,
    input logic        mshr_fwd_go,
    input logic [ 7:0] rsp_busy,
    input logic        bank_rspd_valid,
    input logic [ 3:0] bank_rspd_dest,
    input logic        bank_rspd_last,
    input logic        bank_rspc_valid,
    input logic [ 3:0] bank_rspc_dest,
    input logic [ 2:0] bank_rspc_opcode,
    input logic [ 9:0] xbar_rsp_free,
    input logic [ 7:0] xbar_wback_free,
    input logic [ 9:0] bank_src_ok,
    input logic [29:0] arb_rsp_avail_flat,
    input logic [31:0] mshr_valid,
    input logic [31:0] mshr_linked,
    input logic [31:0] mshr_tail,
    input logic [31:0] mshr_pin_v,
    input logic [ 7:0] vic_valid,
    input logic        vic_retire,
    input logic [31:0] trk_reserved,
    input logic [31:0] trk_active,
    input logic        bank_snp_valid,
    input logic [ 2:0] bank_snp_core,
    input logic [ 7:0] xbar_snp_ready,
    input logic        pipe_p0_alloc_trk,
    input logic [ 4:0] pipe_p0_alloc_trk_idx,
    input logic        early_p4,
    input logic        v_p0,
    input logic        v_p4,
    input logic        tag_we_p4,
    input logic        pipe_p4_rmw,
    input logic        pipe_lbb_we,
    input logic        mrg_lbb_we,
    input logic        mrg_amo_v,
    input logic        rsp_beat0,
    input logic        rsp_b1_v,
    input logic        mshr_fwd_go_q,
    input logic [31:0] mshr_rmw_wait,
    input logic [31:0] mshr_rmw_ready,
    input logic        lba_read_pipe,
    input logic        lba_read_rsp,
    input logic        lbb_read_pipe,
    input logic        lbb_read_rsp,
    input logic        fix_push,
    input logic        fix_full,
    input logic        fix_take,
    input logic        fix_p4,
    input logic        fix_hit_p4
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  bit trace;
  longint cycle;

  initial trace = $test$plusargs("cl2_bank_trace");

  always @(posedge clk) cycle <= cycle + 1;

  // HANDSHAKES AND SCHEDULE
  // A new request arrives only in the cycle after an open window.
  property p_req_after_open;
    @(posedge clk) disable iff (!rst_n) xbar_req_valid |-> $past(
        bank_req_open
    );
  endproperty
  a_req_after_open :
  assert property (p_req_after_open);

  // The window offered while a request is at P0 does not count that
  // request, so the crossbar must not grant behind it.
  property p_open_alternates;
    @(posedge clk) disable iff (!rst_n) xbar_req_valid |=> !xbar_req_valid;
  endproperty
  a_open_alternates :
  assert property (p_open_alternates);

  // The fixed P4 read always finds the data port free.
  property p_rspd_slot_free;
    @(posedge clk) disable iff (!rst_n)
        (pipe_p4_rspd && !pipe_p4_rspd_early) |-> (!rsp_busy[4] || early_p4) && !rsp_busy[5];
  endproperty
  a_rspd_slot_free :
  assert property (p_rspd_slot_free);

  // Response slot counters never go above the slots of their destination.
  // The I/O port (destination 8) keeps two slots, and a core CL2_RSP_SLOTS.
  localparam int CORE_SLOTS = CL2_RSP_SLOTS;
  localparam int IO_SLOTS = 2;

  generate
    for (genvar d = 0; d < 10; d++) begin : g_slot
      localparam int LIMIT = (d == 8) ? IO_SLOTS : CORE_SLOTS;
      a_slot_range :
      assert property (@(posedge clk) disable iff (!rst_n) arb_rsp_avail_flat[d*3+:3] <= 3'(LIMIT));
    end
  endgenerate

  // Messages held in each destination's queue, counted from the first beats
  // and control messages sent and the free pulses. WbAcks are held in their
  // own slots. A source flagged as having a response slot must not have
  // every slot held, counting a slot freed in the same cycle as free.
  int data_held[10];
  int wback_held[8];
  logic rspd_open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rspd_open_q <= 1'b0;
      for (int d = 0; d < 10; d++) data_held[d] <= 0;
      for (int d = 0; d < 8; d++) wback_held[d] <= 0;
    end else begin
      if (bank_rspd_valid) rspd_open_q <= !bank_rspd_last;
      for (int d = 0; d < 10; d++) begin
        int held;
        held = data_held[d];
        if (bank_rspd_valid && !rspd_open_q && bank_rspd_dest == 4'(d)) held++;
        if (bank_rspc_valid && bank_rspc_opcode != CL2_RSP_WB_ACK && bank_rspc_dest == 4'(d)) held++;
        if (xbar_rsp_free[d] && held > 0) held--;
        data_held[d] <= held;
      end
      for (int d = 0; d < 8; d++) begin
        int held;
        held = wback_held[d];
        if (bank_rspc_valid && bank_rspc_opcode == CL2_RSP_WB_ACK && bank_rspc_dest == 4'(d)) held++;
        if (xbar_wback_free[d] && held > 0) held--;
        wback_held[d] <= held;
      end
    end
  end

  generate
    for (genvar d = 0; d < 9; d++) begin : g_held
      localparam int LIMIT = (d == 8) ? IO_SLOTS : CORE_SLOTS;
      a_data_held :
      assert property (@(posedge clk) disable iff (!rst_n) data_held[d] <= LIMIT);
      a_src_ok_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          bank_src_ok[d] |-> data_held[d] - int'(xbar_rsp_free[d]) < LIMIT);
    end
    // The arbiter's free WbAck slots and the WbAcks the core still holds
    // never add up to more than the core's WbAck slots.
    for (genvar d = 0; d < 8; d++) begin : g_wback_held
      wire [1:0] wback_free = u_arb.wback_avail_q[d] - {1'b0, u_arb.wback_taken_q[d]};
      a_wback_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          wback_held[d] + int'(wback_free) <= CL2_WBACK_SLOTS);
    end
  endgenerate

  // Requests arrive only after initialization.
  a_req_init :
  assert property (@(posedge clk) disable iff (!rst_n) xbar_req_valid |-> init_done);

  // A pick dropped for a new request was offered in a read window.
  a_drop_read :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_p0_drop |-> !arb_pick_install);

  // PIPELINE
  // Every operation issued at P0 reaches P4 four cycles later, and no
  // operation is issued in the cycle of a tag write.
  a_no_stall :
  assert property (@(posedge clk) disable iff (!rst_n) v_p0 |-> ##4 v_p4);
  a_tag_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n) tag_we_p4 |-> !v_p0);

  // MERGE PATH
  // The AmoResult beat finds the data port free, and merge results never
  // meet a WriteBack merge on the write port of line buffer B.
  a_amo_beat_alone :
  assert property (@(posedge clk) disable iff (!rst_n) mrg_amo_v |-> !rsp_beat0 && !rsp_b1_v && !mshr_fwd_go_q);
  a_amo_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_p4_rmw |-> !rsp_busy[6]);
  a_lbb_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(pipe_lbb_we && mrg_lbb_we));
  a_rmw_one_state :
  assert property (@(posedge clk) disable iff (!rst_n) (mshr_rmw_wait & mshr_rmw_ready) == 32'd0);
  a_rmw_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ((mshr_rmw_wait | mshr_rmw_ready) & ~mshr_valid) == 32'd0);

  // TABLE CONSISTENCY
  a_linked_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (mshr_linked & ~mshr_valid) == 32'd0);
  a_tail_linked :
  assert property (@(posedge clk) disable iff (!rst_n) (mshr_tail & ~mshr_linked) == 32'd0);
  a_pin_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (mshr_pin_v & ~mshr_valid) == 32'd0);
  a_trk_active_resv :
  assert property (@(posedge clk) disable iff (!rst_n) (trk_active & ~trk_reserved) == 32'd0);

  // A tracker entry is reserved only when free.
  a_trk_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_p0_alloc_trk |-> !trk_reserved[pipe_p0_alloc_trk_idx]);

  // The snoop output holds until taken.
  a_snp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bank_snp_valid && !xbar_snp_ready[bank_snp_core]) |=> bank_snp_valid);

  // The snoop pick equals a plain scan for the first eligible entry after
  // the last pick, or else the first eligible entry.
  function automatic logic [6:0] snoop_scan();
    int found = -1;
    for (int e = 39; e >= 0; e--) begin
      if (u_snoop.valid_q[e] && ((u_snoop.pending_q[e] & ~u_snoop.busy_q & xbar_snp_ready) != 0))
        found = e;
    end
    for (int e = 39; e >= 0; e--) begin
      if (u_snoop.valid_q[e] && ((u_snoop.pending_q[e] & ~u_snoop.busy_q & xbar_snp_ready) != 0) &&
          u_snoop.after_q[e])
        found = e;
    end
    return (found < 0) ? 7'd0 : {1'b1, 6'(found)};
  endfunction

  a_snoop_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      {u_snoop.pick_v, u_snoop.pick_v ? u_snoop.pick : 6'd0} == snoop_scan());

  // DATA ARRAY COMMAND FROM P3
  // The command for the P4 slot is registered at P3. A WriteBack write
  // decided there must be the one the P4 decision would make, a miss never
  // takes a pinned way, and every array read that P4 answers from was issued.
  // A line-buffer hit answers without one.
  a_wb_write_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_pipe.u_srsp.wb_write_p4 == (u_pipe.u_srsp.sr_wb_tag_p4 && u_pipe.u_srsp.hit_p4 &&
      u_pipe.u_srsp.self_owner_p4 && (u_pipe.u_srsp.sop_p4 == 3'd4)));
  a_victim_unpinned :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_pipe.dec_alloc |-> !u_pipe.pins_p4[u_pipe.vway_p4]);
  a_read_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((u_pipe.dec_data && !u_pipe.dec_early_use && !u_pipe.lbhit_p4) || u_pipe.dec_evict) |-> $past(
      u_pipe.cmd_read_p3
  ));
  // The P3 compare leaves a maintenance clear at P4 out of the row and
  // masks its way instead. That is exact only while a clear never meets an
  // install at P4 or a by-way operation taking its line at P3.
  a_clear_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_pipe.mnt_inval |-> !(u_pipe.v_p4 && u_pipe.inst_p4) &&
      !(u_pipe.v_p3 && u_pipe.first_way_p3));
  a_early_issued :
  assert property (@(posedge clk) disable iff (!rst_n) u_pipe.dec_early_use |-> $past(
      u_pipe.early_go_p2, 2
  ));

  // LINE BUFFER CAPTURE
  // A snooping hit's array read arrives when its capture is due, a capture
  // never shares a cycle with an SRSP write of line buffer B, and two
  // captures never fall due together.
  a_capture_data :
  assert property (@(posedge clk) disable iff (!rst_n) u_pipe.u_lbuf.cap_due |-> u_data.dat_rd_valid);
  a_capture_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(u_pipe.u_lbuf.cap_due && u_pipe.srp_lbb_we_p4));
  a_capture_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      (u_pipe.cap_p4 && u_pipe.u_lbuf.cap_early_p4) |-> !u_pipe.u_lbuf.cap_v_q[3]);

  // LINE BUFFER READ PORTS
  // The pipeline's install reads win the read port, so a response read
  // falling in the same cycle would return another MSHR's half.
  a_lba_read_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(lba_read_pipe && lba_read_rsp));
  a_lbb_read_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(lbb_read_pipe && lbb_read_rsp));

  // DIRECTORY REPAIR
  // The repair queue never overflows, and a repair finds its line in the
  // tags, because every request that could evict it replays meanwhile.
  a_fix_room :
  assert property (@(posedge clk) disable iff (!rst_n) fix_push |-> !fix_full || fix_take);
  a_fix_hits :
  assert property (@(posedge clk) disable iff (!rst_n) fix_p4 |-> fix_hit_p4);

  // SNOOP DATA FORWARD
  // A forward reserved at P3 is always taken at P4, by a snoop response with
  // data that hits.
  a_forward_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_pipe.srp_sfwd_p4 |-> u_pipe.u_srsp.sr_msnp_write_p4 && u_pipe.srp_go_p4);

  // TRACE
  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (xbar_req_valid)
        $display(
            "[%0d] BANK%0d P0 new src %0d line %h",
            cycle,
            cfg_bank_id,
            xbar_req_src,
            xbar_req_addr[43:6]
        );
      if (pipe_p3_ar) $display("[%0d] BANK%0d P3 AR line %h", cycle, cfg_bank_id, pipe_p3_ar_line);
      if (pipe_p4_mshr_v)
        $display(
            "[%0d] BANK%0d P4 mshr %0d line %h ret %0d wm %0d wv %0d ww %0d rp %0d pin %0d miss %0d snp %0d inst %0d sent %0d",
            cycle,
            cfg_bank_id,
            pipe_p4_mshr,
            pipe_p4_line,
            pipe_p4_retire,
            pipe_p4_wait_mshr,
            pipe_p4_wait_victim,
            pipe_p4_wait_way,
            pipe_p4_replay,
            pipe_p4_pin,
            pipe_p4_miss,
            pipe_p4_snp_new,
            pipe_p4_installed,
            pipe_p4_sent
        );
      if (pipe_p4_mshr_v || pipe_p4_srsp_done)
        $display(
            "[%0d]     hitvec %h pins %h trow %h drow %h lm %h busy %0d vic %0d",
            cycle,
            u_pipe.u_match.hit_vec_p4,
            u_pipe.pins_p4,
            u_pipe.trow_p4,
            u_pipe.drow_p4,
            u_pipe.u_match.line_match_p4,
            u_pipe.busy_p4,
            u_pipe.vic_hit_p4
        );
      if (pipe_p4_vic_alloc)
        $display("[%0d] BANK%0d P4 victim line %h", cycle, cfg_bank_id, pipe_p4_vic_line);
      if (pipe_p4_srsp_done || pipe_p4_srsp_retry)
        $display(
            "[%0d] BANK%0d P4 srsp line %h done %0d retry %0d merge %0d proto %0d",
            cycle,
            cfg_bank_id,
            pipe_p4_line,
            pipe_p4_srsp_done,
            pipe_p4_srsp_retry,
            pipe_p4_merge,
            pipe_proto_err
        );
      if (mshr_fwd_go) $display("[%0d] BANK%0d fill forwarded", cycle, cfg_bank_id);
      if ($test$plusargs("cl2_snp_trace"))
        $display(
            "[%0d]   snp8 v %0d pend %b outst %b busy %b cand %0d/%0d send %0d",
            cycle,
            u_snoop.valid_q[8],
            u_snoop.pending_q[8],
            u_snoop.outst_q[8],
            u_snoop.busy_q,
            u_snoop.cand_q,
            u_snoop.cand_idx_q,
            u_snoop.send
        );
      if (pipe_dcmd_valid)
        $display(
            "[%0d] BANK%0d DAT %s set %0d way %0d early %0d",
            cycle,
            cfg_bank_id,
            pipe_dcmd_write ? "WR" : "RD",
            u_pipe.pipe_dcmd_set,
            u_pipe.pipe_dcmd_way,
            u_pipe.early_go_p2
        );
      if (bank_rspd_valid)
        $display(
            "[%0d] BANK%0d RSPD dest %0d half %0d last %0d data %h",
            cycle,
            cfg_bank_id,
            u_rsp.bank_rspd_dest,
            u_rsp.bank_rspd_half,
            u_rsp.bank_rspd_last,
            u_rsp.bank_rspd_data[63:0]
        );
      if (u_snoop.snp_done_v)
        $display("[%0d] BANK%0d snoop done %0d", cycle, cfg_bank_id, u_snoop.snp_done_idx);
      if (bank_snp_valid && xbar_snp_ready[bank_snp_core])
        $display(
            "[%0d] BANK%0d snoop sent core %0d line %h stag %h",
            cycle,
            cfg_bank_id,
            bank_snp_core,
            u_snoop.bank_snp_addr,
            u_snoop.bank_snp_stag
        );
      if (u_wbslot.xbar_srsp_valid)
        $display(
            "[%0d] BANK%0d srsp in core %0d op %0d line %h stag %h",
            cycle,
            cfg_bank_id,
            u_wbslot.xbar_srsp_core,
            u_wbslot.xbar_srsp_opcode,
            u_wbslot.xbar_srsp_addr,
            u_wbslot.xbar_srsp_stag
        );
      if (vic_retire) $display("[%0d] BANK%0d victim retired", cycle, cfg_bank_id);
    end
  end

endmodule

bind cl2_bank cl2_bank_chk #(
    .BANKS(BANKS),
    .SETS (SETS)
) u_cl2_bank_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cfg_bank_id          (cfg_bank_id),
    .init_done            (init_done),
    .bank_req_open        (bank_req_open),
    .xbar_req_valid       (xbar_req_valid),
    .xbar_req_src         (xbar_req_src),
    .xbar_req_addr        (xbar_req_addr),
    .arb_pick_valid       (arb_pick_valid),
    .arb_pick_install     (arb_pick_install),
    .pipe_p0_drop         (pipe_p0_drop),
    .pipe_dcmd_valid      (pipe_dcmd_valid),
    .pipe_dcmd_write      (pipe_dcmd_write),
    .pipe_p4_rspd         (pipe_p4_rspd),
    .pipe_p4_rspd_early   (pipe_p4_rspd_early),
    .pipe_p4_rspc         (pipe_p4_rspc),
    .pipe_p4_mshr_v       (pipe_p4_mshr_v),
    .pipe_p4_mshr         (pipe_p4_mshr),
    .pipe_p4_line         (pipe_p4_line),
    .pipe_p4_retire       (pipe_p4_retire),
    .pipe_p4_wait_mshr    (pipe_p4_wait_mshr),
    .pipe_p4_wait_victim  (pipe_p4_wait_victim),
    .pipe_p4_wait_way     (pipe_p4_wait_way),
    .pipe_p4_replay       (pipe_p4_replay),
    .pipe_p4_pin          (pipe_p4_pin),
    .pipe_p4_miss         (pipe_p4_miss),
    .pipe_p4_snp_new      (pipe_p4_snp_new),
    .pipe_p4_vic_alloc    (pipe_p4_vic_alloc),
    .pipe_p4_vic_line     (pipe_p4_vic_line),
    .pipe_p4_srsp_done    (pipe_p4_srsp_done),
    .pipe_p4_srsp_retry   (pipe_p4_srsp_retry),
    .pipe_p4_merge        (pipe_p4_merge),
    .pipe_p4_installed    (pipe_p4_installed),
    .pipe_p4_sent         (pipe_p4_sent),
    .pipe_p3_ar           (pipe_p3_ar),
    .pipe_p3_ar_line      (pipe_p3_ar_line),
    .pipe_proto_err       (pipe_proto_err),
    .mshr_fwd_go          (mshr_fwd_go),
    .rsp_busy             (rsp_busy),
    .bank_rspd_valid      (bank_rspd_valid),
    .bank_rspd_dest       (bank_rspd_dest),
    .bank_rspd_last       (bank_rspd_last),
    .bank_rspc_valid      (bank_rspc_valid),
    .bank_rspc_dest       (bank_rspc_dest),
    .bank_rspc_opcode     (bank_rspc_opcode),
    .xbar_rsp_free        (xbar_rsp_free),
    .xbar_wback_free      (xbar_wback_free),
    .bank_src_ok          (bank_src_ok),
    .arb_rsp_avail_flat   (arb_rsp_avail_flat),
    .mshr_valid           (mshr_valid),
    .mshr_linked          (mshr_linked),
    .mshr_tail            (mshr_tail),
    .mshr_pin_v           (mshr_pin_v),
    .vic_valid            (vic_valid),
    .vic_retire           (vic_retire),
    .trk_reserved         (trk_reserved),
    .trk_active           (trk_active),
    .bank_snp_valid       (bank_snp_valid),
    .bank_snp_core        (bank_snp_core),
    .xbar_snp_ready       (xbar_snp_ready),
    .pipe_p0_alloc_trk    (pipe_p0_alloc_trk),
    .pipe_p0_alloc_trk_idx(pipe_p0_alloc_trk_idx),
    .early_p4             (u_pipe.early_p4),
    .v_p0                 (u_pipe.v_p0),
    .v_p4                 (u_pipe.v_p4),
    .tag_we_p4            (u_pipe.tag_we_p4),
    .pipe_p4_rmw          (pipe_p4_rmw),
    .pipe_lbb_we          (pipe_lbb_we),
    .mrg_lbb_we           (mrg_lbb_we),
    .mrg_amo_v            (mrg_amo_v),
    .rsp_beat0            (u_rsp.beat0),
    .rsp_b1_v             (u_rsp.b1_v_q),
    .mshr_fwd_go_q        (mshr_fwd_go),
    .mshr_rmw_wait        (u_mshr.rmw_wait_q),
    .mshr_rmw_ready       (u_mshr.rmw_ready_q),
    .lba_read_pipe        (u_buffer.lba_re_pipe),
    .lba_read_rsp         (u_buffer.lba_re_rsp),
    .lbb_read_pipe        (u_buffer.lbb_re_pipe),
    .lbb_read_rsp         (u_buffer.lbb_re_rsp),
    .fix_push             (rsp_fix_v),
    .fix_full             (fix_full),
    .fix_take             (arb_fix_take),
    .fix_p4               (u_pipe.v_p4 && u_pipe.fix_p4),
    .fix_hit_p4           (u_pipe.hit_p4)
);
