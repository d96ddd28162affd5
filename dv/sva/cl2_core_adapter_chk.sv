// Assertions for cl2_core_adapter.
module cl2_core_adapter_chk #(
    parameter int BANKS = 4,
    parameter int CREDIT_W = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic                ctl_init_done,
    input logic                link_up,
    input logic                core_link_l2_ready,
    input logic                core_link_core_ready,
    input logic                core_req_valid,
    input logic                core_req_credit,
    input logic                core_srsp_valid,
    input logic                core_srsp_last,
    input logic [         2:0] core_srsp_opcode,
    input logic [         7:0] core_srsp_stag,
    input logic                core_srsp_credit,
    input logic                core_ack_valid,
    input logic                core_ack_credit,
    input logic                core_rsp_valid,
    input logic                core_rsp_last,
    input logic [         2:0] core_rsp_opcode,
    input logic [         5:0] core_rsp_txn,
    input logic                core_rsp_credit,
    input logic                core_snp_valid,
    input logic [         7:0] core_snp_stag,
    input logic [        37:0] core_snp_addr,
    input logic                core_snp_credit,
    input logic                adp_ack_valid,
    input logic [CREDIT_W-1:0] req_owed,
    input logic [CREDIT_W-1:0] srsp_owed,
    input logic [CREDIT_W-1:0] ack_owed,
    input logic [CREDIT_W-1:0] rsp_credits,
    input logic                rsp_credit_c1,
    input logic                rsp_start,
    input logic [CREDIT_W-1:0] snp_credits,
    input logic                snp_credit_c1,
    input logic                snp_send,
    input logic [ BANKS*2-1:0] rsp_slot_count,
    input logic [   BANKS-1:0] xbar_rspd_valid,
    input logic [   BANKS-1:0] bank_rspd_last,
    input logic                rsp_pick_stored,
    input logic                rsp_pick_data,
    input logic                rsp_pick_read,
    input logic                rsp_pick_wback,
    input logic [ BANKS*2-1:0] rsp_wback_count,
    input logic [   BANKS-1:0] rsp_wback_in,
    input logic [   BANKS-1:0] rsp_wback_pop,
    input logic                req_valid_c1,
    input logic [         2:0] pool_valid,
    input logic                srsp_valid_c1,
    input logic                srsp_last_c1,
    input logic [         2:0] srsp_opcode_c1,
    input logic [        37:0] srsp_addr_c1,
    input logic [         7:0] srsp_stag_c1,
    input logic                srsp_write_beat,
    input logic                srsp_write_ptr,
    input logic [         1:0] srsp_entry_done,
    input logic                xbar_srsp_take,
    input logic                adp_srsp_valid,
    input logic                adp_srsp_last,
    input logic [         2:0] adp_srsp_opcode,
    input logic [        37:0] adp_srsp_addr
);

  localparam int REQ_CREDITS = 3;
  localparam int SRSP_CREDITS = 2;
  localparam int ACK_CREDITS = 4;
  localparam int SLOTS = 3;
  localparam int WBACK_SLOTS = 2;

  // CREDITS SEEN AT THE CORE PORT
  int   req_held;
  int   srsp_held;
  int   ack_held;
  int   rsp_held;
  int   snp_held;
  logic srsp_in_msg;
  logic rsp_in_msg;
  wire  srsp_first = core_srsp_valid && !srsp_in_msg;
  wire  rsp_first = core_rsp_valid && !rsp_in_msg;

  // the core returns RSP and SNP credits while both levels are high
  wire  credit_open = core_link_l2_ready && core_link_core_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_held <= 0;
      srsp_held <= 0;
      ack_held <= 0;
      rsp_held <= 0;
      snp_held <= 0;
      srsp_in_msg <= 1'b0;
      rsp_in_msg <= 1'b0;
    end else begin
      req_held  <= req_held + int'(core_req_credit) - int'(core_req_valid);
      srsp_held <= srsp_held + int'(core_srsp_credit) - int'(srsp_first);
      ack_held  <= ack_held + int'(core_ack_credit) - int'(core_ack_valid);
      rsp_held  <= credit_open ? rsp_held + int'(core_rsp_credit) - int'(rsp_first) : 0;
      snp_held  <= credit_open ? snp_held + int'(core_snp_credit) - int'(core_snp_valid) : 0;
      if (core_srsp_valid) srsp_in_msg <= !core_srsp_last;
      if (core_rsp_valid) rsp_in_msg <= !core_rsp_last;
    end
  end

  // CREDITS NEVER EXCEED THEIR LIMITS
  a_req_held_limit :
  assert property (@(posedge clk) disable iff (!rst_n) req_held <= REQ_CREDITS)
  else $error("cl2_core_adapter: core holds %0d REQ credits", req_held);

  a_srsp_held_limit :
  assert property (@(posedge clk) disable iff (!rst_n) srsp_held <= SRSP_CREDITS)
  else $error("cl2_core_adapter: core holds %0d SRSP credits", srsp_held);

  a_ack_held_limit :
  assert property (@(posedge clk) disable iff (!rst_n) ack_held <= ACK_CREDITS)
  else $error("cl2_core_adapter: core holds %0d ACK credits", ack_held);

  a_owed_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_owed <= REQ_CREDITS && srsp_owed <= SRSP_CREDITS && ack_owed <= ACK_CREDITS)
  else $error("cl2_core_adapter: credit return counter above its limit");

  a_rsp_credit_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(rsp_credits == '1 && rsp_credit_c1 && !rsp_start))
  else $error("cl2_core_adapter: RSP credit counter overflow");

  a_snp_credit_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(snp_credits == '1 && snp_credit_c1 && !snp_send))
  else $error("cl2_core_adapter: SNP credit counter overflow");

  // NO TRANSFER WITHOUT A CREDIT
  a_req_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) core_req_valid |-> req_held + int'(core_req_credit) > 0)
  else $error("cl2_core_adapter: core sent a request without a REQ credit");

  a_srsp_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) srsp_first |-> srsp_held + int'(core_srsp_credit) > 0)
  else $error("cl2_core_adapter: core sent SRSP without a credit");

  a_ack_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) core_ack_valid |-> ack_held + int'(core_ack_credit) > 0)
  else $error("cl2_core_adapter: core sent ACK without a credit");

  a_rsp_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_first |-> rsp_held > 0)
  else $error("cl2_core_adapter: RSP message sent without a core credit");

  a_snp_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) core_snp_valid |-> snp_held > 0)
  else $error("cl2_core_adapter: snoop sent without a core credit");

  // NO TRANSFER WHILE THE LINK IS DOWN
  a_credit_link_up :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##1 (core_req_credit || core_srsp_credit || core_ack_credit) |-> $past(
      link_up
  ))
  else $error("cl2_core_adapter: credit returned while a link ready level was low");

  a_req_credit_init :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 core_req_credit |-> $past(ctl_init_done))
  else $error("cl2_core_adapter: REQ credit before tag initialization finished");

  a_output_link_up :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (rsp_first || core_snp_valid) |-> $past(
      link_up
  ))
  else $error("cl2_core_adapter: RSP or SNP started while a link ready level was low");

  a_input_link_up :
  assert property (@(posedge clk) disable iff (!rst_n)
    (core_req_valid || core_srsp_valid || core_ack_valid) |-> core_link_l2_ready)
  else $error("cl2_core_adapter: core sent while the L2 port was in reset");

  // MESSAGE FRAMING
  a_rsp_beats_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
    core_rsp_valid && !core_rsp_last |=> core_rsp_valid && core_rsp_last
      && $stable(
      core_rsp_txn
  ) && $stable(
      core_rsp_opcode
  ))
  else $error("cl2_core_adapter: data response beats not on consecutive cycles");

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    a_bank_beats_consecutive :
    assert property (@(posedge clk) disable iff (!rst_n)
      xbar_rspd_valid[b] && !bank_rspd_last[b] |=> xbar_rspd_valid[b] && bank_rspd_last[b])
    else $error("cl2_core_adapter: bank %0d data beats not on consecutive cycles", b);

    a_slots_limit :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_slot_count[b*2+:2] <= SLOTS)
    else $error("cl2_core_adapter: bank %0d overran its response slots", b);

    a_wback_slots_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
      rsp_wback_count[b*2+:2] <= WBACK_SLOTS &&
      !(rsp_wback_count[b*2+:2] == WBACK_SLOTS && rsp_wback_in[b] && !rsp_wback_pop[b]))
    else $error("cl2_core_adapter: bank %0d overran its WbAck slots", b);
  end

  // A waiting data message starts only with beat 0 in its RAM read register.
  a_rsp_held_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_start && !rsp_pick_wback && rsp_pick_stored && rsp_pick_data |-> rsp_pick_read)
  else $error("cl2_core_adapter: waiting response started before its beat was read");

  // QUEUE CAPACITY
  a_pool_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid_c1 |-> !(&pool_valid))
  else $error("cl2_core_adapter: request arrived with the pool full");

  a_srsp_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    srsp_valid_c1 && !srsp_write_beat |-> !srsp_entry_done[srsp_write_ptr])
  else $error("cl2_core_adapter: SRSP message arrived with the FIFO full");

  a_ack_credit_next :
  assert property (@(posedge clk) disable iff (!rst_n) adp_ack_valid && link_up |=> core_ack_credit)
  else $error("cl2_core_adapter: ACK credit not returned the cycle after the ACK");

  // SNOOPS OUTSTANDING AT THE CORE PORT
  // A snoop is outstanding from the cycle it is sent on SNP until the core
  // answers its tag. A snoop response that answers none is dropped in the
  // port, as is any message routed by its tag to a bank that is not built.
  logic [255:0] snp_open;
  logic [37:0] snp_line[256];
  logic srsp_keep_c1;
  logic srsp_answer_c1;
  logic [37:0] srsp_line_c1;  // line of the snoop answered, which the message carries on
  wire port_snoop = core_srsp_opcode < 3'd4;
  wire port_by_tag = core_srsp_opcode != 3'd4 && core_srsp_opcode != 3'd5;
  wire port_answers = port_snoop &&
      (snp_open[core_srsp_stag] || (core_snp_valid && core_snp_stag == core_srsp_stag));
  wire port_keep = !(port_snoop && !port_answers) && !(port_by_tag && int'(core_srsp_stag[7:6]) >= BANKS);
  wire port_srsp_first = core_srsp_valid && link_up && !srsp_in_msg;

  function automatic bit bank_open(logic [255:0] open, logic [1:0] bank);
    for (int i = 0; i < 64; i++) if (open[{bank, 6'(i)}]) return 1;
    return 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_open <= '0;
      srsp_keep_c1 <= 1'b0;
      srsp_answer_c1 <= 1'b0;
    end else begin
      logic [255:0] open;
      open = snp_open;
      if (core_snp_valid) begin
        // a bank has one snoop outstanding to a core until its answer reaches the bank
        a_snp_one_per_bank :
        assert (!bank_open(snp_open, core_snp_stag[7:6]))
        else $error("cl2_core_adapter: second snoop of bank %0d sent before the core answered the first", core_snp_stag[7:6]);
        open[core_snp_stag] = 1'b1;
        snp_line[core_snp_stag] <= core_snp_addr;
      end
      if (port_srsp_first) begin
        if (port_answers) open[core_srsp_stag] = 1'b0;
        srsp_keep_c1 <= port_keep;
        srsp_answer_c1 <= port_answers;
        srsp_line_c1 <= (snp_open[core_srsp_stag]) ? snp_line[core_srsp_stag] : core_snp_addr;
      end
      snp_open <= open;
    end
  end

  // SRSP ORDER
  logic [40:0] srsp_order[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srsp_order.delete();
    end else begin
      if (xbar_srsp_take && adp_srsp_last) begin
        a_srsp_order_nonempty :
        assert (srsp_order.size() != 0)
        else $error("cl2_core_adapter: SRSP message left that never arrived");
        if (srsp_order.size() != 0) begin
          a_srsp_order :
          assert (srsp_order[0] == {adp_srsp_opcode, adp_srsp_addr})
          else $error("cl2_core_adapter: SRSP messages left out of order");
          void'(srsp_order.pop_front());
        end
      end
      if (srsp_valid_c1 && srsp_last_c1 && srsp_keep_c1)
        srsp_order.push_back({srsp_opcode_c1, srsp_answer_c1 ? srsp_line_c1 : srsp_addr_c1});
    end
  end

  a_srsp_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) xbar_srsp_take |-> adp_srsp_valid)
  else $error("cl2_core_adapter: SRSP beat taken from an empty FIFO");

endmodule

bind cl2_core_adapter cl2_core_adapter_chk #(
    .BANKS(BANKS)
) u_core_adapter_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctl_init_done     (ctl_init_done),
    .link_up           (link_up),
    .core_link_l2_ready(core_link_l2_ready),
    .core_link_core_ready(core_link_core_ready),
    .core_req_valid    (core_req_valid),
    .core_req_credit   (core_req_credit),
    .core_srsp_valid   (core_srsp_valid),
    .core_srsp_last    (core_srsp_last),
    .core_srsp_opcode  (core_srsp_opcode),
    .core_srsp_stag    (core_srsp_stag),
    .core_srsp_credit  (core_srsp_credit),
    .core_ack_valid    (core_ack_valid),
    .core_ack_credit   (core_ack_credit),
    .core_rsp_valid    (core_rsp_valid),
    .core_rsp_last     (core_rsp_last),
    .core_rsp_opcode   (core_rsp_opcode),
    .core_rsp_txn      (core_rsp_txn),
    .core_rsp_credit   (core_rsp_credit),
    .core_snp_valid    (core_snp_valid),
    .core_snp_stag     (core_snp_stag),
    .core_snp_addr     (core_snp_addr),
    .core_snp_credit   (core_snp_credit),
    .adp_ack_valid     (adp_ack_valid),
    .req_owed          (u_req_credit.owed),
    .srsp_owed         (u_srsp_credit.owed),
    .ack_owed          (u_ack_credit.owed),
    .rsp_credits       (u_rsp_queue.rsp_credits),
    .rsp_credit_c1     (rsp_credit_c1),
    .rsp_start         (u_rsp_queue.start),
    .snp_credits       (u_snp_queue.snp_credits),
    .snp_credit_c1     (snp_credit_c1),
    .snp_send          (u_snp_queue.send),
    .rsp_slot_count    (u_rsp_queue.slot_count),
    .xbar_rspd_valid   (xbar_rspd_valid),
    .bank_rspd_last    (bank_rspd_last),
    .rsp_pick_stored   (u_rsp_queue.stored[u_rsp_queue.pick]),
    .rsp_pick_data     (u_rsp_queue.slot_data[u_rsp_queue.pick_k]),
    .rsp_pick_read     (u_rsp_queue.prefetched[u_rsp_queue.pick]),
    .rsp_pick_wback    (u_rsp_queue.pick_wback),
    .rsp_wback_count   (u_rsp_queue.wback_count),
    .rsp_wback_in      (u_rsp_queue.wback_in),
    .rsp_wback_pop     (u_rsp_queue.wback_pop),
    .req_valid_c1      (req_valid_c1),
    .pool_valid        (u_req_pool.entry_valid),
    .srsp_valid_c1     (srsp_valid_c1),
    .srsp_last_c1      (srsp_last_c1),
    .srsp_opcode_c1    (srsp_opcode_c1),
    .srsp_addr_c1      (srsp_addr_c1),
    .srsp_stag_c1      (srsp_stag_c1),
    .srsp_write_beat   (u_srsp_fifo.write_beat),
    .srsp_write_ptr    (u_srsp_fifo.write_ptr),
    .srsp_entry_done   (u_srsp_fifo.entry_done),
    .xbar_srsp_take    (xbar_srsp_take),
    .adp_srsp_valid    (adp_srsp_valid),
    .adp_srsp_last     (adp_srsp_last),
    .adp_srsp_opcode   (adp_srsp_opcode),
    .adp_srsp_addr     (adp_srsp_addr)
);
