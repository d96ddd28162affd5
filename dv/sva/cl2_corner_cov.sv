// Cover points of the bank corner cases in the test plan.
module cl2_corner_cov (
    input logic clk,
    input logic rst_n
);

  `include "cl2_defs.vh"

  // P4 REQUEST DECISION
  logic req_v;
  logic io_req;
  logic [1:0] opcode;
  logic owner_v;
  logic [15:0] pins;

  assign req_v   = u_pipe.u_decide.req_v_p4;
  assign io_req  = u_pipe.u_decide.req_io_p4;
  assign opcode  = u_pipe.u_decide.req_opcode_p4;
  assign owner_v = u_pipe.u_decide.hdir_p4[CL2_DIR_OWNER_V];
  assign pins    = u_pipe.u_decide.pins_p4;

  // A WriteBack or Evict that overtook a snoop to its core has its WbAck held.
  c_wb_cross_snoop :
  cover property (@(posedge clk) disable iff (!rst_n) u_pipe.u_srsp.srp_wback_hold_p4);

  // A WriteBack or Evict meets a snoop to its core that is decided but not
  // yet sent, of a snooping MSHR or of a victim entry. The snoop stays due.
  logic [CL2_CORE_W-1:0] wb_core;
  logic [CL2_STAG_IDX_W-1:0] wb_mshr_entry;
  logic [CL2_STAG_IDX_W-1:0] wb_victim_entry;

  assign wb_core = u_pipe.u_srsp.core_p4;
  assign wb_mshr_entry = CL2_STAG_IDX_W'(u_pipe.snooper_p4);
  assign wb_victim_entry = CL2_STAG_IDX_W'(CL2_MSHRS) + CL2_STAG_IDX_W'(u_pipe.vic_hit_idx_p4);

  c_wb_meets_unsent :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_pipe.u_srsp.sr_wb_tag_p4 && u_pipe.u_srsp.snooper_hit_p4 &&
      u_snoop.valid_q[wb_mshr_entry] && u_snoop.pending_q[wb_mshr_entry][wb_core]);

  c_wb_meets_unsent_victim :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_pipe.u_srsp.srp_wb_vic_p4 &&
      u_snoop.valid_q[wb_victim_entry] && u_snoop.pending_q[wb_victim_entry][wb_core]);

  // A sharer's CleanUnique finds its line in a victim entry.
  c_upgrade_backinv :
  cover property (@(posedge clk) disable iff (!rst_n)
      req_v && !io_req && (opcode == CL2_REQ_CLEAN_UNIQUE) && u_pipe.u_decide.vic_hit_p4);

  // An I/O merge hits a line owned by an L1 and snoops the owner.
  c_io_merge_owned :
  cover property (@(posedge clk) disable iff (!rst_n)
      io_req && (opcode == CL2_REQ_CLEAN_UNIQUE) && owner_v && u_pipe.u_decide.dec_snoop);

  // An AMO hits a line owned by a core and snoops the owner.
  c_amo_owned :
  cover property (@(posedge clk) disable iff (!rst_n)
      !io_req && (opcode == CL2_REQ_AMO) && owner_v && u_pipe.u_decide.dec_snoop);

  // A miss finds every way of its set pinned.
  c_set_all_pinned :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_pipe.u_decide.miss_p4 && (pins == 16'hffff));

  // A dirty victim is read from the array with a double-bit error.
  c_ecc_dirty_victim :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_victim.capture && u_victim.dat_rd_uncorrectable &&
      u_victim.dirty_q[u_victim.pipe_vic_rd_idx]);

endmodule

bind cl2_bank cl2_corner_cov u_cl2_corner_cov (
    .clk  (clk),
    .rst_n(rst_n)
);
