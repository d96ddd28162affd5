// Bound checker for the snoop engine and its tracker hold.
module cl2_snoop_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        bank_snp_valid,
    input logic [ 2:0] bank_snp_core,
    input logic [ 0:0] bank_snp_opcode,
    input logic [37:0] bank_snp_addr,
    input logic [ 7:0] bank_snp_stag,
    input logic [ 7:0] xbar_snp_ready,
    input logic        send,
    input logic [ 2:0] send_core,
    input logic [ 7:0] busy_q,
    input logic [ 7:0] trk_block,
    input logic        pipe_p4_snp_close,
    input logic [ 5:0] pipe_p4_snp_close_idx,
    input logic [ 7:0] close_outst,
    input logic [ 2:0] pipe_p4_core,
    input logic        pipe_p4_snp_new,
    input logic [ 5:0] pipe_p4_snp_idx,
    input logic [ 7:0] pipe_p4_snp_targets,
    input logic [39:0] valid_q,
    input logic [ 7:0] pending_q  [40],
    input logic [ 5:0] cand_idx_q,
    input logic        pick_v,
    input logic [ 5:0] pick,
    input logic [39:0] after_q
);

  // SNOOP OUTPUT HANDSHAKE
  a_snp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bank_snp_valid && !xbar_snp_ready[bank_snp_core]) |=>
      bank_snp_valid && $stable(
      bank_snp_core
  ) && $stable(
      bank_snp_addr
  ) && $stable(
      bank_snp_stag
  ) && $stable(
      bank_snp_opcode
  ));

  // One snoop per core at a time, never to a core holding a grant of the line.
  a_one_per_core :
  assert property (@(posedge clk) disable iff (!rst_n) send |-> !busy_q[send_core]);
  a_tracker_hold :
  assert property (@(posedge clk) disable iff (!rst_n) send |-> !trk_block[send_core]);

  // A response closes only an outstanding snoop, of its own core and entry.
  a_close_busy :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_p4_snp_close |-> busy_q[pipe_p4_core]);
  a_close_outst :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_p4_snp_close |-> (pipe_p4_snp_close_idx < 6'd40) && close_outst[pipe_p4_core]);

  // A table entry is set up only when free.
  a_new_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_p4_snp_new |-> !valid_q[pipe_p4_snp_idx]);

  // PENDING SNOOPS
  // A snoop the bank has decided stays pending until it is sent, also when
  // a WriteBack or Evict of its core overtakes it. Only a new set-up of the
  // entry may clear a pending bit otherwise.
  logic [39:0] valid_past;
  logic [ 7:0] pending_past[40];
  logic [ 7:0] may_fall    [40];
  logic [ 7:0] dropped     [40];
  logic [39:0] drop_any;
  logic [ 5:0] drop_entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_past <= '0;
    else valid_past <= valid_q;
  end

  always @(posedge clk) begin
    for (int e = 0; e < 40; e++) begin
      pending_past[e] <= pending_q[e];
      may_fall[e] <= ((send && cand_idx_q == 6'(e)) ? 8'(1) << send_core : '0) |
          ((pipe_p4_snp_new && pipe_p4_snp_idx == 6'(e)) ? '1 : '0);
    end
  end

  always_comb begin
    drop_entry = '0;
    for (int e = 39; e >= 0; e--) begin
      dropped[e]  = valid_past[e] ? pending_past[e] & ~pending_q[e] & ~may_fall[e] : '0;
      drop_any[e] = |dropped[e];
      if (drop_any[e]) drop_entry = 6'(e);
    end
  end

  a_pending_sent :
  assert property (@(posedge clk) disable iff (!rst_n) drop_any == '0)
  else $error("cl2_snoop: entry %0d dropped unsent snoops to cores %b", drop_entry,
              dropped[drop_entry]);

  // ENTRY COMPLETION
  // Every target of an entry is sent its snoop and answers it before the
  // entry frees. The targets, sends and closing responses are tracked here
  // apart from the table bits.
  logic [7:0] targets [40];
  logic [7:0] sent    [40];
  logic [7:0] answered[40];
  logic [39:0] open_end;
  logic [ 5:0] open_entry;

  always @(posedge clk) begin
    if (send) sent[cand_idx_q][send_core] <= 1'b1;
    if (pipe_p4_snp_close && pipe_p4_snp_close_idx < 6'd40)
      answered[pipe_p4_snp_close_idx][pipe_p4_core] <= 1'b1;
    if (pipe_p4_snp_new) begin
      targets[pipe_p4_snp_idx]  <= pipe_p4_snp_targets;
      sent[pipe_p4_snp_idx]     <= '0;
      answered[pipe_p4_snp_idx] <= '0;
    end
  end

  always_comb begin
    open_entry = '0;
    for (int e = 39; e >= 0; e--) begin
      open_end[e] = valid_past[e] && !valid_q[e] &&
          (sent[e] != targets[e] || answered[e] != targets[e]);
      if (open_end[e]) open_entry = 6'(e);
    end
  end

  a_entry_answered :
  assert property (@(posedge clk) disable iff (!rst_n) open_end == '0)
  else $error("cl2_snoop: entry %0d freed with targets %b, sent %b, answered %b", open_entry,
              targets[open_entry], sent[open_entry], answered[open_entry]);

  // The pointer mask holds the entries above the last pick.
  a_after_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_v |=> after_q == ({40{1'b1}} << (7'($past(pick)) + 7'd1)));
  a_after_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !pick_v |=> $stable(after_q));

endmodule

bind cl2_snoop cl2_snoop_chk u_cl2_snoop_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .bank_snp_valid       (bank_snp_valid),
    .bank_snp_core        (bank_snp_core),
    .bank_snp_opcode      (bank_snp_opcode),
    .bank_snp_addr        (bank_snp_addr),
    .bank_snp_stag        (bank_snp_stag),
    .xbar_snp_ready       (xbar_snp_ready),
    .send                 (send),
    .send_core            (send_core),
    .busy_q               (busy_q),
    .trk_block            (trk_block),
    .pipe_p4_snp_close    (pipe_p4_snp_close),
    .pipe_p4_snp_close_idx(pipe_p4_snp_close_idx),
    .close_outst          (outst_q[pipe_p4_snp_close_idx]),
    .pipe_p4_core         (pipe_p4_core),
    .pipe_p4_snp_new      (pipe_p4_snp_new),
    .pipe_p4_snp_idx      (pipe_p4_snp_idx),
    .pipe_p4_snp_targets  (pipe_p4_snp_targets),
    .valid_q              (valid_q),
    .pending_q            (pending_q),
    .cand_idx_q           (cand_idx_q),
    .pick_v               (pick_v),
    .pick                 (pick),
    .after_q              (after_q)
);
