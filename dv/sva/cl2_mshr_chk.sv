// Bound checker for the MSHR file, its AXI read port and fill forwarding.
module cl2_mshr_chk (
    input logic          clk,
    input logic          rst_n,
    input logic          pipe_p0_alloc,
    input logic [   4:0] pipe_p0_alloc_mshr,
    input logic [  31:0] valid_q,
    input logic [  31:0] linked_q,
    input logic [  31:0] wait_m_q,
    input logic [  31:0] tail_q,
    input logic [  31:0] pin_q,
    input logic [  31:0] miss_q,
    input logic [  31:0] ar_done,             // with a read loaded in the last cycle
    input logic [  31:0] got0_q,
    input logic [  31:0] got1_q,
    input logic [  31:0] ferr_q,
    input logic [  31:0] fdec_q,
    input logic [  31:0] vsrc_q,
    input logic [ 255:0] join_vec_q,
    input logic [ 255:0] join_vec_d,
    input logic [ 127:0] cur_src_flat,
    input logic [ 319:0] cur_src_hot,
    input logic [1215:0] mshr_line_flat,
    input logic          retire,
    input logic [   4:0] retire_idx,
    input logic          bank_ar_valid,
    input logic [  37:0] bank_ar_line,
    input logic [   4:0] bank_ar_mshr,
    input logic          axm_ar_ready,
    input logic          axm_r_valid,
    input logic [   4:0] axm_r_mshr,
    input logic          axm_r_half,
    input logic          mshr_fwd_go,
    input logic          fwd_snoop_q,
    input logic [   4:0] fwd_mshr_q,
    input logic          fwd_q,
    input logic          pipe_p4_sfwd,
    input logic          mshr_fwd_port_go,
    input logic [  31:0] behind_q,
    input logic [  31:0] reader_vec,
    input logic [  31:0] quiet,
    input logic [  31:0] amo_vec,
    input logic [  31:0] mnt_vec,
    input logic          pipe_p4_join
);

  // ALLOCATION AND RETIREMENT
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_p0_alloc |-> !valid_q[pipe_p0_alloc_mshr]);
  a_retire_valid :
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> valid_q[retire_idx]);

  // LINKS
  a_linked_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (linked_q & ~valid_q) == 0);
  a_tail_linked :
  assert property (@(posedge clk) disable iff (!rst_n) (tail_q & ~linked_q) == 0);
  a_pin_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (pin_q & ~valid_q) == 0);

  // One active MSHR per line: among the linked entries that wait on no other
  // MSHR, no two hold the same line. One tail per line as well.
  function automatic bit two_heads();
    for (int i = 0; i < 32; i++) begin
      for (int j = i + 1; j < 32; j++) begin
        if (mshr_line_flat[i*38+:38] == mshr_line_flat[j*38+:38]) begin
          if (linked_q[i] && linked_q[j] && !wait_m_q[i] && !wait_m_q[j]) return 1;
          if (tail_q[i] && tail_q[j]) return 1;
        end
      end
    end
    return 0;
  endfunction

  a_one_active :
  assert property (@(posedge clk) disable iff (!rst_n) !two_heads());

  // AXI READ
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bank_ar_valid && !axm_ar_ready) |=>
      bank_ar_valid && $stable(
      bank_ar_line
  ) && $stable(
      bank_ar_mshr
  ));
  a_ar_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_ar_valid |-> valid_q[bank_ar_mshr] && ar_done[bank_ar_mshr]);

  // FILL BEATS
  a_r_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      axm_r_valid |-> valid_q[axm_r_mshr] && ar_done[axm_r_mshr]);
  a_dec_is_err :
  assert property (@(posedge clk) disable iff (!rst_n) (fdec_q & ~ferr_q) == 0);
  a_r_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      axm_r_valid |-> !(axm_r_half ? got1_q[axm_r_mshr] : got0_q[axm_r_mshr]));

  // A fill is forwarded only with its way held. A snoop response forward
  // goes after its MSHR has retired.
  a_fwd_pinned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mshr_fwd_go && !fwd_snoop_q) |-> pin_q[fwd_mshr_q] && miss_q[fwd_mshr_q]);

  // The forward registers load only while nothing is armed, so a snoop
  // response must never reach P4 with a forward armed.
  a_sfwd_unarmed :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_p4_sfwd |-> !fwd_q);

  // The port valid uses its own copy of the forward go.
  a_port_go_copy :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_fwd_port_go == mshr_fwd_go);

  // JOINED REQUESTERS AND VICTIM HAND-OVER
  // Joiners sit only on a pinned miss that reads memory, a fill with joiners
  // is never forwarded, and no entry retires with a joiner unanswered. The
  // last joiner is answered in the retirement cycle, so the check looks at
  // the next state.
  function automatic bit stray_join();
    for (int i = 0; i < 32; i++) begin
      if (join_vec_q[i*8+:8] != 0 && !(valid_q[i] && miss_q[i] && pin_q[i] && !vsrc_q[i])) return 1;
    end
    return 0;
  endfunction

  a_join_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !stray_join());
  a_join_answered :
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> join_vec_d[retire_idx*8+:8] == 0);
  a_fwd_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mshr_fwd_go && !fwd_snoop_q) |-> join_vec_q[fwd_mshr_q*8+:8] == 0);
  // The registered decode of the current requester matches the encoded one
  // in every valid entry.
  function automatic bit hot_mismatch();
    for (int i = 0; i < 32; i++) begin
      for (int d = 0; d < 10; d++) begin
        if (valid_q[i] && (cur_src_hot[i*10+d] != (cur_src_flat[i*4+:4] == 4'(d)))) return 1;
      end
    end
    return 0;
  endfunction

  a_src_hot :
  assert property (@(posedge clk) disable iff (!rst_n) !hot_mismatch());
  a_take_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) (vsrc_q & ar_done) == 0);

  // ORDER AT ONE LINE
  // Each entry is stamped when it links. An entry that retires leaves no
  // older linked entry of its line behind, so no operation passes one that
  // parked before it. A join, a dropped prefetch and an AMO refused at its
  // first pass retire unlinked without touching the line, and maintenance
  // keeps its own order.
  longint cycle;
  longint link_stamp[32];
  logic [31:0] linked_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      linked_prev <= '0;
    end else begin
      cycle <= cycle + 1;
      linked_prev <= linked_q;
      for (int i = 0; i < 32; i++) begin
        if (linked_q[i] && !linked_prev[i]) link_stamp[i] <= cycle;
      end
    end
  end

  // An entry linked in the last cycle has its stamp only from the next one.
  function automatic longint stamp(int i);
    return (linked_q[i] && !linked_prev[i]) ? cycle : link_stamp[i];
  endfunction

  function automatic bit same_line(int i, int j);
    return mshr_line_flat[i*38+:38] == mshr_line_flat[j*38+:38];
  endfunction

  function automatic bit passed_older(int i);
    if (!linked_q[i] && (pipe_p4_join || quiet[i] || amo_vec[i])) return 0;
    if (mnt_vec[i]) return 0;
    for (int j = 0; j < 32; j++) begin
      bit older = !linked_q[i] || (stamp(j) < stamp(i));
      bit ahead = valid_q[j] && linked_q[j] && !mnt_vec[j] && same_line(i, j);
      if (j != i && ahead && older) return 1;
    end
    return 0;
  endfunction

  a_line_order :
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> !passed_older(retire_idx));

  // Every entry with a ReadShared waiting behind it in its line's chain
  // carries the mark that makes its own ReadShared grant DataShared.
  function automatic bit reader_unmarked();
    for (int j = 0; j < 32; j++) begin
      if (valid_q[j] && wait_m_q[j] && reader_vec[j]) begin
        for (int i = 0; i < 32; i++) begin
          bit older = stamp(i) < stamp(j);
          bit ahead = valid_q[i] && linked_q[i] && same_line(i, j);
          if (i != j && ahead && older && !behind_q[i]) return 1;
        end
      end
    end
    return 0;
  endfunction

  a_reader_marked :
  assert property (@(posedge clk) disable iff (!rst_n) !reader_unmarked());
  a_behind_linked :
  assert property (@(posedge clk) disable iff (!rst_n) (behind_q & ~linked_q) == 0);

endmodule

bind cl2_mshr cl2_mshr_chk u_cl2_mshr_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .pipe_p0_alloc     (pipe_p0_alloc),
    .pipe_p0_alloc_mshr(pipe_p0_alloc_mshr),
    .valid_q           (valid_q),
    .linked_q          (linked_q),
    .wait_m_q          (wait_m_q),
    .tail_q            (tail_q),
    .pin_q             (pin_q),
    .miss_q            (miss_q),
    .ar_done           (ar_done),
    .got0_q            (got0_q),
    .got1_q            (got1_q),
    .ferr_q            (ferr_q),
    .fdec_q            (fdec_q),
    .vsrc_q            (vsrc_q),
    .join_vec_q        (u_join.join_vec_q),
    .join_vec_d        (u_join.join_vec_d),
    .cur_src_flat      (cur_src_flat),
    .cur_src_hot       (cur_src_hot),
    .mshr_line_flat    (mshr_line_flat),
    .retire            (retire),
    .retire_idx        (retire_idx),
    .bank_ar_valid     (bank_ar_valid),
    .bank_ar_line      (bank_ar_line),
    .bank_ar_mshr      (bank_ar_mshr),
    .axm_ar_ready      (axm_ar_ready),
    .axm_r_valid       (axm_r_valid),
    .axm_r_mshr        (axm_r_mshr),
    .axm_r_half        (axm_r_half),
    .mshr_fwd_go       (mshr_fwd_go),
    .fwd_snoop_q       (u_fwd.fwd_snoop_q),
    .fwd_mshr_q        (u_fwd.fwd_mshr_q),
    .fwd_q             (u_fwd.fwd_q),
    .pipe_p4_sfwd      (pipe_p4_sfwd),
    .mshr_fwd_port_go  (mshr_fwd_port_go),
    .behind_q          (behind_q),
    .reader_vec        (reader_vec),
    .quiet             (quiet),
    .amo_vec           (amo_vec),
    .mnt_vec           (mnt_vec),
    .pipe_p4_join      (pipe_p4_join)
);

// The checkers of the victim buffer and the writeback slots come in with
// this file, which every bank and top testbench already lists.
`include "dv/sva/cl2_victim_chk.sv"
`include "dv/sva/cl2_wbslot_chk.sv"
