// Response output, data beats from the array, line buffers and fills.
module cl2_bank_rsp #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512
) (
    clk,
    rst_n,
    cfg_bank_id,
    pipe_p2_early_resv,
    pipe_waypred_miss,
    rsp_early_ok,
    mshr_fwd_resv,
    mshr_fwd_cancel,
    rsp_fwd_ok,
    mshr_sfwd_resv,
    rsp_sfwd_ok,
    pipe_p4_rspd,
    pipe_p4_rspd_early,
    pipe_p4_rspd_lb,
    pipe_p4_rspd_lbsel,
    pipe_p4_rspd_err,
    pipe_p4_rspd_dec,
    pipe_p4_rspd_ecc,
    pipe_p4_rspd_watch,
    pipe_p4_rsp_opcode,
    pipe_p4_rsp_txn,
    pipe_p4_rsp_ctag,
    pipe_p4_rsp_dest,
    pipe_p4_rsp_crit,
    pipe_p4_mshr,
    pipe_p4_line,
    pipe_p4_rspc,
    pipe_p4_rspc_status,
    pipe_p4_amo_resv,
    mrg_amo_v,
    mrg_amo_dest,
    mrg_amo_txn,
    mrg_amo_status,
    mrg_amo_old,
    mshr_fwd_go,
    mshr_fwd_port_go,
    mshr_fwd_data0,
    mshr_fwd_data1,
    mshr_fwd_dest,
    mshr_fwd_txn,
    mshr_fwd_tracker,
    mshr_fwd_crit,
    mshr_fwd_opcode,
    dat_rd_valid,
    dat_rd_line,
    dat_rd_corrected,
    dat_rd_uncorrectable,
    dat_rd_syndrome,
    rsp_lb_re,
    rsp_lb_rsel,
    rsp_lb_raddr,
    lba_rdata,
    lbb_rdata,
    bank_rspd_valid,
    bank_rspd_dest,
    bank_rspd_opcode,
    bank_rspd_status,
    bank_rspd_txn,
    bank_rspd_ctag,
    bank_rspd_half,
    bank_rspd_last,
    bank_rspd_data,
    bank_rspc_valid,
    bank_rspc_dest,
    bank_rspc_opcode,
    bank_rspc_status,
    bank_rspc_txn,
    bank_rspc_ctag,
    rsp_ecc_v,
    rsp_ecc_uncorr,
    rsp_ecc_syndrome,
    rsp_ecc_line,
    rsp_fix_v,
    rsp_fix_line,
    rsp_fix_core,
    rsp_watch_v,
    rsp_watch_line_flat,
    rsp_busy
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  /* verilator lint_off UNUSEDSIGNAL */  // the bank hash ignores bank bits above the bank count
  `include "cl2_defs.vh"
  `include "cl2_geom.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire [CL2_BANK_ID_W-1:0] cfg_bank_id;

  // DATA PORT SCHEDULE
  input wire pipe_p2_early_resv;
  input wire pipe_waypred_miss;
  output wire rsp_early_ok;
  input wire mshr_fwd_resv;
  input wire mshr_fwd_cancel;
  output wire rsp_fwd_ok;
  input wire mshr_sfwd_resv;
  output wire rsp_sfwd_ok;

  // DATA MESSAGE FROM P4
  input wire pipe_p4_rspd;
  input wire pipe_p4_rspd_early;
  input wire pipe_p4_rspd_lb;
  input wire pipe_p4_rspd_lbsel;
  input wire pipe_p4_rspd_err;
  input wire pipe_p4_rspd_dec;  // I/O read, the fill error was a DECERR
  input wire pipe_p4_rspd_ecc;  // a line-buffer line read from the array with a double-bit error
  input wire pipe_p4_rspd_watch;  // a grant whose holder entry waits for the array read
  input wire [CL2_RSP_OP_W-1:0] pipe_p4_rsp_opcode;
  input wire [CL2_TXN_W-1:0] pipe_p4_rsp_txn;
  input wire [CL2_CTAG_W-1:0] pipe_p4_rsp_ctag;
  input wire [CL2_SRC_W-1:0] pipe_p4_rsp_dest;
  input wire pipe_p4_rsp_crit;
  input wire [CL2_MSHR_W-1:0] pipe_p4_mshr;
  input wire [CL2_LA_W-1:0] pipe_p4_line;

  // CONTROL MESSAGE FROM P4
  input wire pipe_p4_rspc;
  input wire [CL2_STATUS_W-1:0] pipe_p4_rspc_status;

  // AMORESULT FROM THE MERGE PATH, SIX CYCLES AFTER P4
  input wire pipe_p4_amo_resv;
  input wire mrg_amo_v;
  input wire [CL2_SRC_W-1:0] mrg_amo_dest;
  input wire [CL2_TXN_W-1:0] mrg_amo_txn;
  input wire [CL2_STATUS_W-1:0] mrg_amo_status;
  input wire [CL2_AMO_W-1:0] mrg_amo_old;

  // FORWARDED FILL
  input wire mshr_fwd_go;
  input wire mshr_fwd_port_go;
  input wire [CL2_BEAT_W-1:0] mshr_fwd_data0;
  input wire [CL2_BEAT_W-1:0] mshr_fwd_data1;
  input wire [CL2_SRC_W-1:0] mshr_fwd_dest;
  input wire [CL2_TXN_W-1:0] mshr_fwd_txn;
  input wire [CL2_TRACKER_W-1:0] mshr_fwd_tracker;
  input wire mshr_fwd_crit;
  input wire [CL2_RSP_OP_W-1:0] mshr_fwd_opcode;

  // DATA SOURCES
  input wire dat_rd_valid;
  input wire [CL2_LINE_W-1:0] dat_rd_line;
  input wire dat_rd_corrected;
  input wire dat_rd_uncorrectable;
  input wire [CL2_SYNDROME_W-1:0] dat_rd_syndrome;
  output wire rsp_lb_re;
  output wire rsp_lb_rsel;
  output wire [CL2_MSHR_W:0] rsp_lb_raddr;
  input wire [CL2_BEAT_W-1:0] lba_rdata;
  input wire [CL2_BEAT_W-1:0] lbb_rdata;

  // RESPONSE PORTS
  output wire bank_rspd_valid;
  output wire [CL2_SRC_W-1:0] bank_rspd_dest;
  output wire [CL2_RSP_OP_W-1:0] bank_rspd_opcode;
  output wire [CL2_STATUS_W-1:0] bank_rspd_status;
  output wire [CL2_TXN_W-1:0] bank_rspd_txn;
  output wire [CL2_CTAG_W-1:0] bank_rspd_ctag;
  output wire bank_rspd_half;
  output wire bank_rspd_last;
  output wire [CL2_BEAT_W-1:0] bank_rspd_data;
  output reg bank_rspc_valid;
  output reg [CL2_SRC_W-1:0] bank_rspc_dest;
  output reg [CL2_RSP_OP_W-1:0] bank_rspc_opcode;
  output reg [CL2_STATUS_W-1:0] bank_rspc_status;
  output reg [CL2_TXN_W-1:0] bank_rspc_txn;
  output reg [CL2_CTAG_W-1:0] bank_rspc_ctag;

  // ECC EVENTS ON RESPONSE READS
  output wire rsp_ecc_v;
  output wire rsp_ecc_uncorr;
  output wire [CL2_SYNDROME_W-1:0] rsp_ecc_syndrome;
  output wire [CL2_LA_W-1:0] rsp_ecc_line;

  // GRANTS WAITING FOR THEIR ECC RESULT
  output wire rsp_fix_v;  // the holder written at P4 must be taken out again
  output wire [CL2_LA_W-1:0] rsp_fix_line;
  output wire [CL2_CORE_W-1:0] rsp_fix_core;
  output wire [3:0] rsp_watch_v;
  output wire [4*CL2_LA_W-1:0] rsp_watch_line_flat;

  // SCHEDULE FOR CHECKERS
  output wire [7:0] rsp_busy;

  localparam integer DEPTH = 4;

  // DATA PORT SCHEDULE
  // Bit k is set when the data port is taken k cycles from now. P4 reads
  // take cycles 4 and 5, early reads decided at P2 take 5 and 6, fills 1
  // and 2, and snoop data forwards reserved at P3 take 2 and 3.
  reg [7:0] busy_q;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [7:0] busy_now;  // bit 0 is the current cycle and is not carried on
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    busy_now = busy_q;
    if (pipe_waypred_miss) begin
      busy_now[3] = 1'b0;
      busy_now[4] = 1'b0;
    end
    if (mshr_fwd_cancel) begin
      busy_now[0] = 1'b0;
      busy_now[1] = 1'b0;
    end
    if (pipe_p4_rspd && !pipe_p4_rspd_early) begin
      busy_now[4] = 1'b1;
      busy_now[5] = 1'b1;
    end
    if (pipe_p4_amo_resv) begin
      busy_now[6] = 1'b1;
    end
    if (pipe_p2_early_resv) begin
      busy_now[5] = 1'b1;
      busy_now[6] = 1'b1;
    end
    if (mshr_fwd_resv) begin
      busy_now[1] = 1'b1;
      busy_now[2] = 1'b1;
    end
    if (mshr_sfwd_resv) begin
      busy_now[2] = 1'b1;
      busy_now[3] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 8'd0;
    end else begin
      busy_q <= {1'b0, busy_now[7:1]};
    end
  end

  assign rsp_early_ok = !busy_q[5] && !busy_q[6];
  assign rsp_fwd_ok   = !busy_q[1] && !busy_q[2];
  assign rsp_sfwd_ok  = !busy_q[2] && !busy_q[3];
  assign rsp_busy     = busy_q;

  // MESSAGES WAITING FOR THEIR DATA
  // Position p holds a message whose first beat leaves p cycles later.
  reg [DEPTH-1:0] pend_v_q;
  reg [CL2_SRC_W-1:0] pend_dest_q[0:DEPTH-1];
  reg [CL2_RSP_OP_W-1:0] pend_opcode_q[0:DEPTH-1];
  reg [CL2_TXN_W-1:0] pend_txn_q[0:DEPTH-1];
  reg [CL2_CTAG_W-1:0] pend_ctag_q[0:DEPTH-1];
  reg pend_crit_q[0:DEPTH-1];
  reg pend_lb_q[0:DEPTH-1];
  reg pend_lbsel_q[0:DEPTH-1];
  reg pend_err_q[0:DEPTH-1];
  reg pend_dec_q[0:DEPTH-1];
  reg pend_ecc_q[0:DEPTH-1];
  reg [DEPTH-1:0] pend_watch_q;
  reg [CL2_MSHR_W-1:0] pend_mshr_q[0:DEPTH-1];
  reg [CL2_LA_W-1:0] pend_line_q[0:DEPTH-1];
  integer p;

  wire [1:0] ins_pos = pipe_p4_rspd_early ? 2'd2 : 2'd3;

  wire [DEPTH-1:0] pend_ins = pipe_p4_rspd ? ({{(DEPTH - 1) {1'b0}}, 1'b1} << ins_pos) :
      {DEPTH{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_v_q <= {DEPTH{1'b0}};
    end else begin
      pend_v_q <= {1'b0, pend_v_q[DEPTH-1:1]} | pend_ins;
    end
  end

  always @(posedge clk) begin
    for (p = 0; p < DEPTH - 1; p = p + 1) begin
      pend_dest_q[p]   <= pend_dest_q[p+1];
      pend_opcode_q[p] <= pend_opcode_q[p+1];
      pend_txn_q[p]    <= pend_txn_q[p+1];
      pend_ctag_q[p]   <= pend_ctag_q[p+1];
      pend_crit_q[p]   <= pend_crit_q[p+1];
      pend_lb_q[p]     <= pend_lb_q[p+1];
      pend_lbsel_q[p]  <= pend_lbsel_q[p+1];
      pend_err_q[p]    <= pend_err_q[p+1];
      pend_dec_q[p]    <= pend_dec_q[p+1];
      pend_ecc_q[p]    <= pend_ecc_q[p+1];
      pend_watch_q[p]  <= pend_watch_q[p+1];
      pend_mshr_q[p]   <= pend_mshr_q[p+1];
      pend_line_q[p]   <= pend_line_q[p+1];
    end
    if (pipe_p4_rspd) begin
      pend_dest_q[ins_pos]   <= pipe_p4_rsp_dest;
      pend_opcode_q[ins_pos] <= pipe_p4_rsp_opcode;
      pend_txn_q[ins_pos]    <= pipe_p4_rsp_txn;
      pend_ctag_q[ins_pos]   <= pipe_p4_rsp_ctag;
      pend_crit_q[ins_pos]   <= pipe_p4_rsp_crit;
      pend_lb_q[ins_pos]     <= pipe_p4_rspd_lb;
      pend_lbsel_q[ins_pos]  <= pipe_p4_rspd_lbsel;
      pend_err_q[ins_pos]    <= pipe_p4_rspd_err;
      pend_dec_q[ins_pos]    <= pipe_p4_rspd_dec;
      pend_ecc_q[ins_pos]    <= pipe_p4_rspd_ecc;
      pend_watch_q[ins_pos]  <= pipe_p4_rspd_watch;
      pend_mshr_q[ins_pos]   <= pipe_p4_mshr;
      pend_line_q[ins_pos]   <= pipe_p4_line;
    end
  end

  // LINE BUFFER READS, CRITICAL HALF TWO CYCLES AHEAD
  wire lb_read2 = pend_v_q[2] && pend_lb_q[2];
  wire lb_read1 = pend_v_q[1] && pend_lb_q[1];

  assign rsp_lb_re = lb_read2 || lb_read1;
  assign rsp_lb_rsel = lb_read2 ? pend_lbsel_q[2] : pend_lbsel_q[1];
  assign rsp_lb_raddr = lb_read2 ? {pend_mshr_q[2], pend_crit_q[2]} :
      {pend_mshr_q[1], !pend_crit_q[1]};

  // FIRST BEAT
  wire beat0 = pend_v_q[0];
  wire [CL2_BEAT_W-1:0] lb_rdata0 = pend_lbsel_q[0] ? lbb_rdata : lba_rdata;
  wire [CL2_BEAT_W-1:0] arr_crit = pend_crit_q[0] ? dat_rd_line[CL2_LINE_W-1:CL2_BEAT_W] :
      dat_rd_line[CL2_BEAT_W-1:0];
  wire [CL2_BEAT_W-1:0] arr_other = pend_crit_q[0] ? dat_rd_line[CL2_BEAT_W-1:0] :
      dat_rd_line[CL2_LINE_W-1:CL2_BEAT_W];
  wire arr_uncorr = pend_lb_q[0] ? pend_ecc_q[0] : dat_rd_uncorrectable;
  wire [CL2_STATUS_W-1:0] beat0_status = pend_err_q[0] ?
      (pend_dec_q[0] ? CL2_STATUS_DEC_ERR : CL2_STATUS_BUS_ERR) :
      arr_uncorr ? CL2_STATUS_ECC_ERR : CL2_STATUS_OKAY;

  assign rsp_ecc_v        = beat0 && !pend_lb_q[0] && dat_rd_valid &&
      (dat_rd_corrected || dat_rd_uncorrectable);
  assign rsp_ecc_uncorr = dat_rd_uncorrectable;
  assign rsp_ecc_syndrome = dat_rd_syndrome;
  assign rsp_ecc_line = pend_line_q[0];

  // An uncorrectable word in a grant read from the array is known only now,
  // after the directory recorded the requester at P4.
  assign rsp_fix_v = beat0 && pend_watch_q[0] && dat_rd_uncorrectable;
  assign rsp_fix_line = pend_line_q[0];
  assign rsp_fix_core = pend_dest_q[0][CL2_CORE_W-1:0];

  genvar g;
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_watch
      assign rsp_watch_v[g] = pend_v_q[g] && pend_watch_q[g];
      assign rsp_watch_line_flat[g*CL2_LA_W+:CL2_LA_W] = pend_line_q[g];
    end
  endgenerate

  // SECOND BEAT
  reg                    b1_v_q;
  reg                    b1_lb_q;
  reg                    b1_lbsel_q;
  reg [   CL2_SRC_W-1:0] b1_dest_q;
  reg [CL2_RSP_OP_W-1:0] b1_opcode_q;
  reg [CL2_STATUS_W-1:0] b1_status_q;
  reg [   CL2_TXN_W-1:0] b1_txn_q;
  reg [  CL2_CTAG_W-1:0] b1_ctag_q;
  reg                    b1_half_q;
  reg [  CL2_BEAT_W-1:0] b1_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b1_v_q <= 1'b0;
    end else begin
      b1_v_q <= beat0 || mshr_fwd_go;
    end
  end

  // The forward's second beat is loaded whenever no first beat leaves, so
  // the R beat reaches only the valid flop and the port valid.
  always @(posedge clk) begin
    if (beat0) begin
      b1_lb_q     <= pend_lb_q[0];
      b1_lbsel_q  <= pend_lbsel_q[0];
      b1_dest_q   <= pend_dest_q[0];
      b1_opcode_q <= pend_opcode_q[0];
      b1_status_q <= beat0_status;
      b1_txn_q    <= pend_txn_q[0];
      b1_ctag_q   <= pend_ctag_q[0];
      b1_half_q   <= !pend_crit_q[0];
      b1_data_q   <= arr_other;
    end else begin
      b1_lb_q     <= 1'b0;
      b1_lbsel_q  <= 1'b0;
      b1_dest_q   <= mshr_fwd_dest;
      b1_opcode_q <= mshr_fwd_opcode;
      b1_status_q <= CL2_STATUS_OKAY;
      b1_txn_q    <= mshr_fwd_txn;
      b1_ctag_q   <= {cfg_bank_id, mshr_fwd_tracker};
      b1_half_q   <= !mshr_fwd_crit;
      b1_data_q   <= mshr_fwd_data1;
    end
  end

  wire [CL2_BEAT_W-1:0] b1_data = b1_lb_q ? (b1_lbsel_q ? lbb_rdata : lba_rdata) : b1_data_q;

  // DATA PORT
  // The schedule keeps the sources apart. An AmoResult is a single beat
  // with the old value in the low bits.
  wire [CL2_BEAT_W-1:0] amo_data = {{(CL2_BEAT_W - CL2_AMO_W) {1'b0}}, mrg_amo_old};

  assign bank_rspd_valid = beat0 || b1_v_q || mrg_amo_v || mshr_fwd_port_go;
  assign bank_rspd_dest = beat0 ? pend_dest_q[0] : b1_v_q ? b1_dest_q : mrg_amo_v ? mrg_amo_dest :
      mshr_fwd_dest;
  assign bank_rspd_opcode = beat0 ? pend_opcode_q[0] : b1_v_q ? b1_opcode_q :
      mrg_amo_v ? CL2_RSP_AMO_RESULT : mshr_fwd_opcode;
  assign bank_rspd_status = beat0 ? beat0_status : b1_v_q ? b1_status_q :
      mrg_amo_v ? mrg_amo_status : CL2_STATUS_OKAY;
  assign bank_rspd_txn = beat0 ? pend_txn_q[0] : b1_v_q ? b1_txn_q : mrg_amo_v ? mrg_amo_txn :
      mshr_fwd_txn;
  assign bank_rspd_ctag = beat0 ? pend_ctag_q[0] : b1_v_q ? b1_ctag_q :
      mrg_amo_v ? {CL2_CTAG_W{1'b0}} : {cfg_bank_id, mshr_fwd_tracker};
  assign bank_rspd_half = beat0 ? pend_crit_q[0] : b1_v_q ? b1_half_q : !mrg_amo_v && mshr_fwd_crit;
  assign bank_rspd_last = (!beat0 && b1_v_q) || mrg_amo_v;
  assign bank_rspd_data = beat0 ? (pend_lb_q[0] ? lb_rdata0 : arr_crit) :
      b1_v_q ? b1_data : mrg_amo_v ? amo_data : mshr_fwd_data0;

  // CONTROL PORT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_rspc_valid <= 1'b0;
    end else begin
      bank_rspc_valid <= pipe_p4_rspc;
    end
  end

  always @(posedge clk) begin
    bank_rspc_dest   <= pipe_p4_rsp_dest;
    bank_rspc_opcode <= pipe_p4_rsp_opcode;
    bank_rspc_status <= pipe_p4_rspc_status;
    bank_rspc_txn    <= pipe_p4_rsp_txn;
    bank_rspc_ctag   <= pipe_p4_rsp_ctag;
  end

endmodule
