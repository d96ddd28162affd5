module cl2_scrub_chk #(
    parameter int SETS = 512
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    bank_init_done,
    input logic                    seq_req_valid,
    input logic [             2:0] seq_req_op,
    input logic [            37:0] seq_req_line,
    input logic [$clog2(SETS)-1:0] seq_req_set,
    input logic [             3:0] seq_req_way,
    input logic                    scr_seq_take,
    input logic                    mnt_req_valid,
    input logic [             2:0] mnt_req_op,
    input logic [            37:0] mnt_req_line,
    input logic [$clog2(SETS)-1:0] mnt_req_set,
    input logic [             3:0] mnt_req_way,
    input logic                    bank_mnt_take
);

  localparam logic [2:0] SCRUB_WAY = 3'd4;

  wire scrub_offered = mnt_req_valid && mnt_req_op == SCRUB_WAY;

  // SEQUENCER SIDE
  a_seq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(seq_req_valid))
  else $error("cl2_scrub: seq_req_valid unknown");

  a_seq_no_scrub :
  assert property (@(posedge clk) disable iff (!rst_n) seq_req_valid |-> seq_req_op != SCRUB_WAY)
  else $error("cl2_scrub: the sequencer offered a scrub operation");

  a_seq_held :
  assert property (@(posedge clk) disable iff (!rst_n) seq_req_valid && !scr_seq_take |=>
    seq_req_valid && $stable(
      {seq_req_op, seq_req_line, seq_req_set, seq_req_way}
  ))
  else $error("cl2_scrub: sequencer operation withdrawn or changed before it was taken");

  a_seq_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) scr_seq_take |->
    seq_req_valid && bank_mnt_take && mnt_req_op == seq_req_op
    && mnt_req_set == seq_req_set && mnt_req_way == seq_req_way)
  else $error("cl2_scrub: sequencer take without its operation on the port");

  a_seq_first :
  assert property (@(posedge clk) disable iff (!rst_n) seq_req_valid && !$past(
      scrub_offered && !bank_mnt_take
  ) |-> mnt_req_op == seq_req_op)
  else $error("cl2_scrub: scrub offered ahead of a waiting sequencer operation");

  // BANK PORT
  a_port_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {mnt_req_valid, bank_mnt_take, scr_seq_take}
  ))
  else $error("cl2_scrub: port handshake unknown");

  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) bank_mnt_take |-> mnt_req_valid)
  else $error("cl2_scrub: bank_mnt_take without an offer");

  a_take_seen :
  assert property (@(posedge clk) disable iff (!rst_n) bank_mnt_take |-> $past(
      mnt_req_valid && !bank_mnt_take
  ))
  else $error("cl2_scrub: bank_mnt_take of an offer not on the port the cycle before");

  a_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_req_valid && !bank_mnt_take |=>
    mnt_req_valid && $stable(
      {mnt_req_op, mnt_req_set, mnt_req_way}
  ))
  else $error("cl2_scrub: offer withdrawn or changed before it was taken");

  a_line_from_sequencer :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_req_line == seq_req_line)
  else $error("cl2_scrub: line field not the sequencer's");

  a_scrub_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_offered |-> bank_init_done)
  else $error("cl2_scrub: scrub offered before initialization finished");

  a_idle_sequencer :
  assert property (@(posedge clk) disable iff (!rst_n)
    mnt_req_valid && !seq_req_valid |-> mnt_req_op == SCRUB_WAY)
  else $error("cl2_scrub: operation %0d offered with the sequencer idle", mnt_req_op);

endmodule

bind cl2_scrub cl2_scrub_chk #(
    .SETS(SETS)
) u_cl2_scrub_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .bank_init_done(bank_init_done),
    .seq_req_valid (seq_req_valid),
    .seq_req_op    (seq_req_op),
    .seq_req_line  (seq_req_line),
    .seq_req_set   (seq_req_set),
    .seq_req_way   (seq_req_way),
    .scr_seq_take  (scr_seq_take),
    .mnt_req_valid (mnt_req_valid),
    .mnt_req_op    (mnt_req_op),
    .mnt_req_line  (mnt_req_line),
    .mnt_req_set   (mnt_req_set),
    .mnt_req_way   (mnt_req_way),
    .bank_mnt_take (bank_mnt_take)
);
