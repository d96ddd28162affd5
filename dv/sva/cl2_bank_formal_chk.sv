// Simulation twins of the bank properties proved formally.
module cl2_bank_formal_chk #(
    parameter int MSHRS   = 32,
    parameter int GAP_MAX = 34
) (
    input logic        clk,
    input logic        rst_n,
    input logic        bank_req_open,
    input logic [ 9:0] bank_src_ok,
    input logic        xbar_req_valid,
    input logic [ 3:0] xbar_req_src,
    input logic [ 5:0] xbar_req_txn,
    input logic [43:0] xbar_req_addr,
    input logic        bank_rspd_valid,
    input logic [ 3:0] bank_rspd_dest,
    input logic [ 2:0] bank_rspd_opcode,
    input logic [ 5:0] bank_rspd_txn,
    input logic        bank_rspd_half,
    input logic        bank_rspd_last,
    input logic        mshr_fwd_go,
    input logic        mrg_amo_v
);

  `include "cl2_defs.vh"

  localparam integer DIR_ROW_W = CL2_WAYS * CL2_DIR_W;

  function automatic logic row_exclusive(input logic [DIR_ROW_W-1:0] row);
    row_exclusive = 1'b1;
    for (int w = 0; w < CL2_WAYS; w++) begin
      if (row[w*CL2_DIR_W+CL2_DIR_OWNER_V] &&
          (row[w*CL2_DIR_W+CL2_DIR_SHARER_LSB+:CL2_NCORE] != '0)) begin
        row_exclusive = 1'b0;
      end
    end
  endfunction

  logic hit_p4;
  logic early_p4;
  logic data_opcode;

  assign hit_p4 = u_pipe.dec_data && u_pipe.new_p4;
  assign early_p4 = u_pipe.early_use_p4;
  assign data_opcode = (bank_rspd_opcode == CL2_RSP_DATA_SHARED) ||
      (bank_rspd_opcode == CL2_RSP_DATA_UNIQUE) || (bank_rspd_opcode == CL2_RSP_IO_DATA);

  // HIT LATENCY
  // A new request granted from the data array at P4 sends its critical half
  // 8 cycles after P0, or 7 after an early read of the predicted way, and
  // the other half in the next cycle.
  a_p0_reaches_p4 :
  assert property (@(posedge clk) disable iff (!rst_n)
      xbar_req_valid |-> ##4 (u_pipe.v_p4 && u_pipe.new_p4));

  a_hit_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      (hit_p4 && !early_p4) |-> ##4 (bank_rspd_valid && !bank_rspd_last && data_opcode &&
      (bank_rspd_dest == $past(
      xbar_req_src, 8
  )) && (bank_rspd_txn == $past(
      xbar_req_txn, 8
  )) && (bank_rspd_half == $past(
      xbar_req_addr[5], 8
  ))));

  a_hit_second_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      (hit_p4 && !early_p4) |-> ##5 (bank_rspd_valid && bank_rspd_last && data_opcode &&
      (bank_rspd_dest == $past(
      xbar_req_src, 9
  )) && (bank_rspd_txn == $past(
      xbar_req_txn, 9
  )) && (bank_rspd_half != $past(
      xbar_req_addr[5], 9
  ))));

  a_early_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      (hit_p4 && early_p4) |-> ##3 (bank_rspd_valid && !bank_rspd_last && data_opcode &&
      (bank_rspd_dest == $past(
      xbar_req_src, 7
  )) && (bank_rspd_txn == $past(
      xbar_req_txn, 7
  )) && (bank_rspd_half == $past(
      xbar_req_addr[5], 7
  ))));

  a_early_second_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      (hit_p4 && early_p4) |-> ##4 (bank_rspd_valid && bank_rspd_last && data_opcode &&
      (bank_rspd_dest == $past(
      xbar_req_src, 8
  )) && (bank_rspd_txn == $past(
      xbar_req_txn, 8
  )) && (bank_rspd_half != $past(
      xbar_req_addr[5], 8
  ))));

  c_hit_array :
  cover property (@(posedge clk) disable iff (!rst_n) hit_p4 && !early_p4);
  c_hit_early :
  cover property (@(posedge clk) disable iff (!rst_n) hit_p4 && early_p4);

  // REQUEST SLOTS
  // While some source is eligible a request slot opens within GAP_MAX + 1
  // cycles.
  a_req_slot_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((bank_src_ok != '0) && !bank_req_open) |->
      ##[1:GAP_MAX] (bank_req_open || (bank_src_ok == '0)));

  // DATA PORT
  a_port_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {u_rsp.beat0, u_rsp.b1_v_q, mshr_fwd_go, mrg_amo_v}
  ));

  // DIRECTORY OWNERSHIP
  a_dir_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) u_pipe.u_rows.dir_we_p4 |-> row_exclusive(
      u_pipe.u_rows.dir_wrow_p4
  ));

  // A grant that makes a core the owner finds no other holder.
  a_owner_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      (u_pipe.u_decide.dec_grant && !u_pipe.u_decide.req_io_p4 &&
      u_pipe.u_decide.dec_grant_dir[CL2_DIR_OWNER_V]) |->
      (u_pipe.u_decide.others_p4 == '0));

  // The directory proof assumes that a response forwarding data to a
  // ReadShared comes from the owner.
  a_forward_from_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      (u_pipe.u_srsp.srp_sfwd_p4 && u_pipe.u_srsp.req_rs_q) |-> u_pipe.u_srsp.self_owner_p4);

  // MSHR CHAINS
  // A waiting entry names a live predecessor other than itself, no two
  // waiting entries name the same one, and a retirement wakes at most one.
  logic [MSHRS-1:0] waiting;
  logic chain_live;
  logic chain_unique;

  assign waiting = u_mshr.valid_q & u_mshr.wait_m_q;

  function automatic int pred_of(input int entry);
    pred_of = int'(u_mshr.wait_mi_flat[entry*CL2_MSHR_W+:CL2_MSHR_W]);
  endfunction

  always_comb begin
    chain_live   = 1'b1;
    chain_unique = 1'b1;
    for (int j = 0; j < MSHRS; j++) begin
      if (waiting[j]) begin
        if ((pred_of(j) >= MSHRS) || (pred_of(j) == j) || !u_mshr.valid_q[pred_of(j)]) begin
          chain_live = 1'b0;
        end
        for (int m = j + 1; m < MSHRS; m++) begin
          if (waiting[m] && (pred_of(m) == pred_of(j))) chain_unique = 1'b0;
        end
      end
    end
  end

  a_chain_pred_live :
  assert property (@(posedge clk) disable iff (!rst_n) chain_live);
  a_chain_pred_unique :
  assert property (@(posedge clk) disable iff (!rst_n) chain_unique);
  a_chain_one_wake :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(u_mshr.wake_pred));
  c_chain_wake :
  cover property (@(posedge clk) disable iff (!rst_n) u_mshr.wake_pred != '0);

endmodule

bind cl2_bank cl2_bank_formal_chk #(
    .MSHRS(MSHRS)
) u_cl2_bank_formal_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .bank_req_open   (bank_req_open),
    .bank_src_ok     (bank_src_ok),
    .xbar_req_valid  (xbar_req_valid),
    .xbar_req_src    (xbar_req_src),
    .xbar_req_txn    (xbar_req_txn),
    .xbar_req_addr   (xbar_req_addr),
    .bank_rspd_valid (bank_rspd_valid),
    .bank_rspd_dest  (bank_rspd_dest),
    .bank_rspd_opcode(bank_rspd_opcode),
    .bank_rspd_txn   (bank_rspd_txn),
    .bank_rspd_half  (bank_rspd_half),
    .bank_rspd_last  (bank_rspd_last),
    .mshr_fwd_go     (mshr_fwd_go),
    .mrg_amo_v       (mrg_amo_v)
);
