package bank_tb_pkg;

  import cl2_ref_pkg::*;

  typedef bit [CL2_BEAT_W-1:0] beat_t;

  localparam int IO_RSP_SLOTS = 2;  // the I/O port keeps two response slots

  // KNOBS
  class bank_cfg;
    int banks = 1;
    int sets = 4;
    int bank_id = 0;
    string test = "random";
    longint max_cycles = 400000;
    int progress_limit = 8000;
    int ops = 3000;  // random transactions before the drain
    int issue_pm = 120;  // per mille, per agent and cycle
    int max_out = 3;  // requests outstanding per agent
    bit [7:0] active = 8'hFF;
    int lines_per_set = 24;
    int sets_used = 4;

    // agent behaviour, percent
    int read_unique_pct = 35;
    int clean_unique_pct = 40;
    int read_unique_s_pct = 0;  // upgrades sent as ReadUnique
    int release_s_pct = 25;
    int store_pct = 50;
    int release_m_pct = 35;
    int load_pct = 30;
    int cross_pct = 25;
    int store_on_grant_pct = 40;
    int e_data_pct = 30;
    int snp_inv_pct = 0;  // SnpShared to E or M answered as a SnpInvalidate
    int amo_pct = 0;
    int amo_bad_op_pct = 0;  // AMO operations above maxu
    bit has_atomics = 1;
    bit has_ecc = 1;
    int mask_pm = 0;  // partition mask writes, per mille per cycle

    // crossbar and L1 delays, cycles
    int rsp_delay_max = 3;
    int snp_delay_max = 5;
    int ack_delay_max = 4;
    int srsp_idle_pct = 10;

    // memory
    int r_lat_min = 4;
    int r_lat_max = 40;
    int r_gap_pct = 20;
    int r_gap_max = 6;
    int r_err_pct = 3;
    int interleave_pct = 40;
    int ar_ready_pct = 80;
    int aw_ready_pct = 75;
    int w_ready_pct = 75;
    int b_lat_max = 40;
    bit trace;

    function void load_plusargs();
      void'($value$plusargs("test=%s", test));
      void'($value$plusargs("max_cycles=%d", max_cycles));
      void'($value$plusargs("progress=%d", progress_limit));
      void'($value$plusargs("ops=%d", ops));
      void'($value$plusargs("issue=%d", issue_pm));
      void'($value$plusargs("max_out=%d", max_out));
      void'($value$plusargs("lines=%d", lines_per_set));
      void'($value$plusargs("sets_used=%d", sets_used));
      void'($value$plusargs("cross=%d", cross_pct));
      void'($value$plusargs("r_err=%d", r_err_pct));
      void'($value$plusargs("r_lat_min=%d", r_lat_min));
      void'($value$plusargs("r_lat_max=%d", r_lat_max));
      void'($value$plusargs("r_gap=%d", r_gap_pct));
      void'($value$plusargs("ar_ready=%d", ar_ready_pct));
      void'($value$plusargs("w_ready=%d", w_ready_pct));
      void'($value$plusargs("aw_ready=%d", aw_ready_pct));
      void'($value$plusargs("rsp_delay=%d", rsp_delay_max));
      void'($value$plusargs("snp_delay=%d", snp_delay_max));
      void'($value$plusargs("ack_delay=%d", ack_delay_max));
      void'($value$plusargs("release_m=%d", release_m_pct));
      void'($value$plusargs("release_s=%d", release_s_pct));
      void'($value$plusargs("amo=%d", amo_pct));
      void'($value$plusargs("active=%h", active));
      void'($value$plusargs("masks=%d", mask_pm));
      void'($value$plusargs("read_unique_s=%d", read_unique_s_pct));
      trace = $test$plusargs("trace");
    endfunction
  endclass

  // TRANSACTIONS
  class bank_op;
    int core;
    bit is_release;  // WriteBack or Evict
    bit writeback;
    bit [1:0] opcode;
    line_t line;
    bit half;
    bit [5:0] txn;
    bit [3:0] amo_op;
    bit amo_size;
    word_t amo_data;
    bit [5:0] amo_offset;
    word_t amo_old;
    longint t_create;
    longint t_p0 = -1;
    longint t_grant = -1;
    longint t_ar = -1;
    bit responded;
    bit done;
    bit [2:0] rsp_opcode;
    bit [1:0] rsp_status;
  endclass

`include "bank_io_types.svh"

  class rsp_msg;
    int dest;
    bit [2:0] opcode;
    bit [1:0] status;
    bit [5:0] txn;
    bit [6:0] ctag;
    bit first_half;
    int beats;
    line_data_t data;
    longint t_first;
    longint due;
    bank_op op;
  endclass

  class srsp_msg;
    bit [2:0] opcode;
    line_t line;
    bit [7:0] stag;
    bit [5:0] txn;
    line_data_t data;
    int beat;
    bit stray;  // names no snoop outstanding to the core
  endclass

  class ack_item;
    line_t line;
    bit [4:0] tracker;
    longint due;
    bank_op op;
  endclass

  class axi_read;
    bit [4:0] mshr;
    line_t line;
    bit half;
    longint t_ar;
    bit issued;
    longint t_next;
    int sent;
    bit err[2];
    bit dec;  // the error beats carry DECERR
    bit err_noted;
    line_data_t data;
    bit close;  // beat 1 right after beat 0
  endclass

  class axi_write;
    line_t line;
    line_data_t data;
    int beats;
    bit issued;
    longint t_b = -1;
  endclass

  // L1 AGENT STATE
  class agent_line;
    mesi_t state = MESI_I;
    line_data_t data;
    bank_op busy;  // the one transaction outstanding on this line
    bit grant_at_bank;  // grant issued, CompAck not yet taken
    bit grant_in_flight;  // OKAY grant issued, not yet at the L1
    bit release_at_bank;  // WriteBack or Evict sent, WbAck not yet issued
    int snoop_replies;  // snoop responses not yet taken by the bank
    longint release_acked = -1;  // WbAck issued for the last release, no grant since
    bit release_snooped;  // a snoop has reached the L1 since the last release
    bit stale_snoop;  // snoop in the slot is one the release overtook
  endclass

  class bank_agent;
    int id;
    agent_line lines[line_t];
    bank_op pool[$];
    bank_op by_txn[int];
    int requests;
    srsp_msg srsp_fifo[$];
    longint srsp_last_beat = -10;
    rsp_msg rsp_q[$];
    ack_item ack_q[$];
    longint serial;

    // snoop slot of this bank in the core's adapter
    bit snp_full;
    bit snp_opcode;
    line_t snp_line;
    bit [7:0] snp_stag;
    longint snp_due;
    int snoop_delay = -1;  // fixed cycles to answer a snoop, random when negative

    function agent_line at(line_t la);
      if (!lines.exists(la)) lines[la] = new();
      return lines[la];
    endfunction

    function int free_txn();
      for (int i = 0; i < 64; i++) begin
        int t = (int'(serial) + i) % 64;
        if (!by_txn.exists(t)) return t;
      end
      return -1;
    endfunction

    function bit quiet();
      foreach (lines[la]) if (lines[la].busy != null) return 0;
      return pool.size() == 0 && srsp_fifo.size() == 0 && rsp_q.size() == 0 && ack_q.size() == 0 && !snp_full
          && by_txn.num() == 0;
    endfunction
  endclass

  // PINS
  class bank_pins;
    bit req_open;
    bit [CL2_NSRC-1:0] src_ok;
    bit rspd_valid;
    bit [3:0] rspd_dest;
    bit [2:0] rspd_opcode;
    bit [1:0] rspd_status;
    bit [5:0] rspd_txn;
    bit [6:0] rspd_ctag;
    bit rspd_half;
    bit rspd_last;
    beat_t rspd_data;
    bit rspc_valid;
    bit [3:0] rspc_dest;
    bit [2:0] rspc_opcode;
    bit [1:0] rspc_status;
    bit [5:0] rspc_txn;
    bit [6:0] rspc_ctag;
    bit snp_valid;
    bit [2:0] snp_core;
    bit snp_opcode;
    line_t snp_addr;
    bit [7:0] snp_stag;
    bit [CL2_NCORE-1:0] srsp_ready;
    bit ar_valid;
    line_t ar_line;
    bit ar_half;
    bit [4:0] ar_mshr;
    bit aw_valid;
    line_t aw_line;
    bit w_valid;
    beat_t w_data;
    bit w_last;
    bit init_done;
    bit [3:0] err_valid;
    bit [4*3-1:0] err_type;
    bit [4*38-1:0] err_line;
    bit [4*8-1:0] err_syndrome;
    bit scrub_pass;
    bit [CL2_PEV_N-1:0] perf_event;
    bit mnt_take;
    bit mnt_done;
    bit [1:0] mnt_status;
    bit miss_valid;
    bit [2:0] miss_core;
    line_t miss_line;
    bit [5:0] mshr_used;

    bit req_valid;
    bit [3:0] req_src;
    bit [2:0] req_opcode;
    bit [43:0] req_addr;
    bit [5:0] req_txn;
    bit [3:0] req_amo_op;
    bit req_amo_size;
    word_t req_amo_data;
    line_data_t req_wdata;
    bit [63:0] req_wstrb;
    bit [CL2_NSRC-1:0] rsp_free;
    bit [CL2_NCORE-1:0] wback_free;
    bit [CL2_NCORE-1:0] snp_ready;
    bit srsp_valid;
    bit [2:0] srsp_core;
    bit [2:0] srsp_opcode;
    line_t srsp_addr;
    bit [7:0] srsp_stag;
    bit [5:0] srsp_txn;
    bit srsp_last;
    beat_t srsp_data;
    bit [CL2_NCORE-1:0] ack_valid;
    bit [CL2_NCORE*5-1:0] ack_tracker;
    bit ar_ready;
    bit r_valid;
    bit [4:0] r_mshr;
    bit r_half;
    bit r_last;
    bit r_err;
    bit r_dec;
    beat_t r_data;
    bit aw_ready;
    bit w_ready;
    bit [9*16-1:0] part_mask;
    bit mask_write;
    bit [23:0] scrub_interval;
    bit mnt_valid;
    bit [2:0] mnt_op;
    line_t mnt_line;
    int mnt_set;
    bit [3:0] mnt_way;
  endclass

  // REFERENCE MODEL OF THE BANK
  // The shared model answers every AMO with UNSUPP. Here the AMO results are
  // checked by the environment when they leave the bank, so the model only
  // closes the transaction. A line with an uncorrectable word in the L2 copy
  // may be answered with ECC_ERR.
  class bank_model extends cl2_ref_model;
    bit poisoned[line_t];
    int stat_ecc_grants;

    function new(cl2_geometry geom);
      super.new(geom);
    endfunction

    // A clean by maintenance writes memory and keeps the line, so its holders
    // are not due a back-invalidation.
    bit cleaning[line_t];

    function void mem_write(line_t la, line_data_t data);
      cl2_line_record record = line(la);
      bit dirty_above = 0;
      if (!cleaning.exists(la)) begin
        super.mem_write(la, data);
        return;
      end
      stat_mem_writes++;
      memory[la] = data;
      foreach (record.holder[c]) if (record.holder[c] == MESI_M || record.release_pending[c]) dirty_above = 1;
      if (!dirty_above && data != record.latest)
        error($sformatf("clean of %h wrote %h, latest %h", la, data, record.latest));
    endfunction

    function mesi_t response(cl2_response rsp);
      cl2_request req = lookup(rsp.core, rsp.txn);
      if (rsp.opcode != CL2_RSP_WB_ACK && req != null && req.opcode == CL2_REQ_AMO) begin
        outstanding[rsp.core].delete(int'(rsp.txn));
        stat_grants[CL2_RSP_AMO_RESULT]++;
        if (rsp.opcode != CL2_RSP_AMO_RESULT)
          error($sformatf("core %0d AMO %h txn %0d answered with %s", rsp.core, req.line, req.txn,
                          rsp_name(rsp.opcode)));
        return MESI_I;
      end
      if (rsp.status == CL2_STATUS_ECC_ERR && req != null && poisoned.exists(req.line) &&
          rsp.opcode inside {CL2_RSP_DATA_SHARED, CL2_RSP_DATA_UNIQUE}) begin
        outstanding[rsp.core].delete(int'(rsp.txn));
        stat_ecc_grants++;
        return MESI_I;
      end
      return super.response(rsp);
    endfunction
  endclass

  // ENVIRONMENT
  class bank_env;
    bank_cfg cfg;
    bank_pins pins;
    bank_model model;
    cl2_invariant_checker invariants;
    bank_agent agents[CL2_NCORE];
    bit changed[line_t];  // lines whose L1 state changed this cycle
    longint now;  // cycle that has just ended

    line_t lines[$];
    line_t lines_of_set[int][$];

    // run control
    bit generating;
    int issued_ops;
    bit failed;
    string fail_text;

    // response port state
    rsp_msg rspd_open;
    int slots_used[CL2_NSRC];
    int wback_used[CL2_NCORE];
    bit tracker_busy[32];

    // SRSP bus
    int srsp_core = -1;
    srsp_msg srsp_cur;

    // memory side
    axi_read reads[$];
    axi_write writes[$];
    int w_index;  // first write still owed W beats
    axi_read r_cur;  // read whose beat 1 must go next
    bit hold_line[line_t];
    bit [1:0] force_err[line_t];
    bit force_dec[line_t];  // a forced error of the line is a DECERR
    int fill_err_pending[line_t];
    int fixed_latency = -1;
    bit mask_write_request;
    int cu_cross_pct = 40;
    int race_reader = -1;  // core that reads a line whenever it is back-invalidated elsewhere
    int release_after_ack_pct;
    bit store_before_release = 1;
    int inval_shared_pct;  // SnpInvalidate answered with S, against the L1 rules

    // statistics
    int lat_hist[int];
    longint r_to_rsp[$];
    int stat_snoops;
    int stat_crossings;
    int stat_cross_release;
    int stat_cross_upgrade;
    int stat_upgrade_ack;
    int stat_upgrade_data;
    int stat_bus_err;
    int stat_err_beat1;
    int stat_r_gaps;
    int stat_backinv;
    int stat_amo_control;
    int stat_amo_ok;
    int stat_amo_status[4];
    int ecc_events[line_t][3];  // per line: corrected, uncorrectable, syndrome zero
    int victim_ram_events[line_t][3];  // the same for victim RAM reads, third unused
    bit [7:0] victim_ram_syndrome[line_t];  // of the last victim RAM event
    bit ecc_allow[line_t];
    int stat_miss_events;
    int miss_reports[line_t];  // miss port reports per line
    int miss_report_core[line_t];  // core of the last report

    // maintenance port
    int mnt_taken;
    int mnt_done_count;
    bit [1:0] mnt_last_status;
    int scrub_passes;
    int stat_stale_snoops;
    int stat_inval_shared;
    int snoops_to[CL2_NCORE];
    int stat_fill_err;
    longint last_r0_cycle[line_t];

`include "bank_io_env.svh"

    function new(bank_cfg cfg);
      cl2_geometry geom = new(cfg.banks, cfg.sets);
      this.cfg = cfg;
      pins = new();
      model = new(geom);
      invariants = new(model);
      foreach (agents[c]) begin
        agents[c] = new();
        agents[c].id = c;
      end
    endfunction

    function void add_line(line_t la, int set);
      if (model.geom.bank_of(la) != cfg.bank_id)
        fail($sformatf("line %h maps to bank %0d in the model, %0d expected", la, model.geom.bank_of(la), cfg.bank_id));
      if (model.geom.set_of(la) != set) fail($sformatf("line %h set %0d in the model, %0d expected", la,
                                                     model.geom.set_of(la), set));
      lines.push_back(la);
      lines_of_set[set].push_back(la);
    endfunction

    function void log(string text);
      if (cfg.trace) $display("[%0d] %s", now, text);
    endfunction

    function void fail(string text);
      if (!failed) fail_text = $sformatf("[%0d] %s", now, text);
      failed = 1;
      $display("[%0d] ERROR %s", now, text);
    endfunction

    function int chance(int pct);
      return ($urandom_range(99, 0) < pct);
    endfunction

    // CYCLE
    function void tick(longint cycle);
      now = cycle;
      model.tick(cycle);
      io_monitor();
      monitor_requests();
      monitor_responses();
      monitor_acks();
      monitor_snoops();
      monitor_srsp();
      monitor_axi();
      monitor_errors();
      monitor_events();
      monitor_maintenance();

      pins.rsp_free = '0;
      pins.wback_free = '0;
      pins.mask_write = mask_write_request;
      mask_write_request = 0;
      deliver_responses();
      deliver_snoops();
      foreach (agents[c]) pins.snp_ready[c] = !agents[c].snp_full;
      agent_actions();
      drive_requests();
      drive_srsp();
      drive_acks();
      drive_axi();
      watchdog();
      check_invariants();
      if (model.errors != 0 && !failed) fail(model.first_error);
    endfunction

    function void check_invariants();
      foreach (changed[la]) begin
        mesi_t states[CL2_NCORE];
        foreach (agents[c]) states[c] = agents[c].lines.exists(la) ? agents[c].lines[la].state : MESI_I;
        invariants.check(la, states);
      end
      changed.delete();
    endfunction

    // REQUEST PORT
    function void monitor_requests();
      bank_op op;
      if (!pins.req_valid || pins.req_src >= CL2_NCORE) return;
      op = agents[pins.req_src].by_txn[int'(pins.req_txn)];
      op.t_p0 = now;
      log($sformatf("P0   core %0d %s %h half %0d txn %0d", op.core, cl2_ref_model::req_name(op.opcode), op.line,
                    op.half, op.txn));
    endfunction

    function void drive_requests();
      int pick = -1;
      longint oldest = 0;
      bank_op op;
      pins.req_valid = 0;
      if (!pins.req_open || !pins.init_done) return;
      if (io_drive()) return;
      foreach (agents[c]) begin
        if (agents[c].pool.size() == 0 || !pins.src_ok[c]) continue;
        if (pick < 0 || agents[c].pool[0].t_create < oldest) begin
          pick = c;
          oldest = agents[c].pool[0].t_create;
        end
      end
      if (pick < 0) return;
      op = agents[pick].pool.pop_front();
      pins.req_valid = 1;
      pins.req_src = 4'(pick);
      pins.req_opcode = 3'(op.opcode);
      pins.req_addr = {op.line, op.half, 5'($urandom_range(31, 0))};
      pins.req_txn = op.txn;
      pins.req_amo_op = op.amo_op;
      pins.req_amo_size = op.amo_size;
      pins.req_amo_data = op.amo_data;
      if (op.opcode == CL2_REQ_AMO) pins.req_addr[5:0] = op.amo_offset;
    endfunction

    // RESPONSE PORTS
    function bank_op lookup(int dest, bit [5:0] txn, string what);
      if (dest >= CL2_NCORE) begin
        fail($sformatf("%s to destination %0d, no such core", what, dest));
        return null;
      end
      if (!agents[dest].by_txn.exists(int'(txn))) begin
        fail($sformatf("%s to core %0d txn %0d matches no outstanding transaction", what, dest, txn));
        return null;
      end
      return agents[dest].by_txn[int'(txn)];
    endfunction

    function void take_slot(int dest);
      slots_used[dest]++;
      if (slots_used[dest] > CL2_RSP_SLOTS)
        fail($sformatf("core %0d has %0d response messages in its %0d slots", dest,
                       slots_used[dest], CL2_RSP_SLOTS));
    endfunction

    function void take_wback_slot(int dest);
      wback_used[dest]++;
      if (wback_used[dest] > CL2_WBACK_SLOTS)
        fail($sformatf("core %0d has %0d WbAcks in its %0d WbAck slots", dest,
                       wback_used[dest], CL2_WBACK_SLOTS));
    endfunction

    function void open_grant(rsp_msg msg);
      agent_line rec = agents[msg.dest].at(msg.op.line);
      bit [4:0] tracker = msg.ctag[4:0];
      if (msg.ctag[6:5] != 2'(cfg.bank_id))
        fail($sformatf("grant to core %0d ctag %h names bank %0d", msg.dest, msg.ctag, msg.ctag[6:5]));
      if (tracker_busy[tracker]) fail($sformatf("grant to core %0d reuses busy tracker %0d", msg.dest, tracker));
      if (int'(tracker) >= CL2_TRACKERS) fail($sformatf("grant tracker %0d out of range", tracker));
      tracker_busy[tracker] = 1;
      rec.grant_at_bank = 1;
      rec.release_acked = -1;
      rec.grant_in_flight = (msg.status == CL2_STATUS_OKAY);
    endfunction

    function void first_response(rsp_msg msg);
      bank_op op = msg.op;
      log($sformatf("RSP  core %0d %s status %0d %h txn %0d ctag %h", msg.dest, cl2_ref_model::rsp_name(msg.opcode),
                    msg.status, op.line, msg.txn, msg.ctag));
      if (op.responded) fail($sformatf("core %0d txn %0d answered twice", msg.dest, msg.txn));
      op.responded = 1;
      op.t_grant = now;
      op.rsp_opcode = msg.opcode;
      op.rsp_status = msg.status;
      if (op.t_p0 < 0) fail($sformatf("core %0d txn %0d answered before it was issued", msg.dest, msg.txn));
      else if (!op.is_release) lat_hist[int'(now - op.t_p0)]++;
      if (last_r0_cycle.exists(op.line) && now - last_r0_cycle[op.line] <= 4 && !op.is_release)
        r_to_rsp.push_back(now - last_r0_cycle[op.line]);
    endfunction

    function void monitor_responses();
      rsp_msg msg;
      // data port
      if (rspd_open != null) begin
        if (!pins.rspd_valid) fail($sformatf("second beat of %s to core %0d missing", cl2_ref_model::rsp_name(
                                             rspd_open.opcode), rspd_open.dest));
        else begin
          if (pins.rspd_dest != 4'(rspd_open.dest) || pins.rspd_opcode != rspd_open.opcode ||
              pins.rspd_txn != rspd_open.txn || pins.rspd_status != rspd_open.status)
            fail("second data beat header differs from the first");
          if (pins.rspd_half == rspd_open.first_half) fail("second data beat repeats the first half");
          if (!pins.rspd_last) fail("second data beat without last");
          rspd_open.data[pins.rspd_half*CL2_BEAT_W+:CL2_BEAT_W] = pins.rspd_data;
          complete_response(rspd_open);
        end
        rspd_open = null;
      end else if (pins.rspd_valid) begin
        msg = new();
        msg.dest = int'(pins.rspd_dest);
        msg.opcode = pins.rspd_opcode;
        msg.status = pins.rspd_status;
        msg.txn = pins.rspd_txn;
        msg.ctag = pins.rspd_ctag;
        msg.first_half = pins.rspd_half;
        msg.t_first = now;
        msg.op = lookup(msg.dest, msg.txn, cl2_ref_model::rsp_name(msg.opcode));
        if (msg.op != null) begin
          take_slot(msg.dest);
          if (msg.op.is_release) fail($sformatf("%s on the data port answers a WriteBack or Evict", cl2_ref_model::rsp_name(
                                             msg.opcode)));
          first_response(msg);
          msg.data[pins.rspd_half*CL2_BEAT_W+:CL2_BEAT_W] = pins.rspd_data;
          case (msg.opcode)
            CL2_RSP_DATA_SHARED, CL2_RSP_DATA_UNIQUE: begin
              if (pins.rspd_last) fail("first beat of a data response has last set");
              if (pins.rspd_half != msg.op.half)
                fail($sformatf("core %0d %h: first beat carries half %0d, critical half is %0d", msg.dest, msg.op.line,
                               pins.rspd_half, msg.op.half));
              open_grant(msg);
              rspd_open = msg;
            end
            CL2_RSP_AMO_RESULT: begin
              if (!pins.rspd_last) fail("AmoResult without last");
              check_amo(msg, pins.rspd_data[63:0]);
              complete_response(msg);
            end
            default: fail($sformatf("opcode %0d on the data port", msg.opcode));
          endcase
        end
      end

      // control port
      if (pins.rspc_valid) begin
        msg = new();
        msg.dest = int'(pins.rspc_dest);
        msg.opcode = pins.rspc_opcode;
        msg.status = pins.rspc_status;
        msg.txn = pins.rspc_txn;
        msg.ctag = pins.rspc_ctag;
        msg.t_first = now;
        msg.op = lookup(msg.dest, msg.txn, cl2_ref_model::rsp_name(msg.opcode));
        if (msg.op != null) begin
          if (msg.opcode == CL2_RSP_WB_ACK) take_wback_slot(msg.dest);
          else take_slot(msg.dest);
          first_response(msg);
          case (msg.opcode)
            CL2_RSP_UPGRADE_ACK: begin
              if (msg.op.is_release) fail("UpgradeAck answers a WriteBack or Evict");
              open_grant(msg);
            end
            // An AmoResult without data (UNSUPP) is accepted on the control port.
            CL2_RSP_AMO_RESULT: begin
              if (msg.op.is_release || msg.op.opcode != CL2_REQ_AMO) fail("AmoResult answers no AMO");
              if (msg.status == CL2_STATUS_OKAY) fail("AmoResult with data on the control port");
              stat_amo_control++;
              check_amo(msg, '0);
            end
            CL2_RSP_WB_ACK: begin
              if (!msg.op.is_release) fail($sformatf("WbAck to core %0d answers a request", msg.dest));
              agents[msg.dest].at(msg.op.line).release_at_bank = 0;
              agents[msg.dest].at(msg.op.line).release_acked = now;
            end
            default: fail($sformatf("opcode %0d on the control port", msg.opcode));
          endcase
          complete_response(msg);
        end
      end
    endfunction

    // AMO RESULTS
    // An AMO takes effect at the bank when its AmoResult leaves. Every later
    // grant of the line is issued after that, so the model applies the
    // operation to the latest value here.
    static function word_t amo_apply(bit [3:0] op, bit size, word_t old, word_t operand);
      word_t a = size ? old : word_t'(signed'(old[31:0]));
      word_t b = size ? operand : word_t'(signed'(operand[31:0]));
      word_t ua = size ? old : {32'd0, old[31:0]};
      word_t ub = size ? operand : {32'd0, operand[31:0]};
      case (op)
        CL2_AMO_SWAP: return operand;
        CL2_AMO_ADD: return old + operand;
        CL2_AMO_AND: return old & operand;
        CL2_AMO_OR: return old | operand;
        CL2_AMO_XOR: return old ^ operand;
        CL2_AMO_MIN: return (signed'(a) < signed'(b)) ? old : operand;
        CL2_AMO_MAX: return (signed'(a) > signed'(b)) ? old : operand;
        CL2_AMO_MINU: return (ua < ub) ? old : operand;
        default: return (ua > ub) ? old : operand;
      endcase
    endfunction

    function void check_amo(rsp_msg msg, word_t value);
      bank_op op = msg.op;
      cl2_line_record record;
      cl2_request req;
      bit misaligned;
      string where;
      if (op.opcode != CL2_REQ_AMO) begin
        fail($sformatf("AmoResult to core %0d answers a %s", msg.dest, cl2_ref_model::req_name(op.opcode)));
        return;
      end
      record = model.line(op.line);
      req = model.lookup(op.core, op.txn);
      misaligned = op.amo_size ? (op.amo_offset[2:0] != 0) : (op.amo_offset[1:0] != 0);
      where = $sformatf("core %0d AMO op %0d size %0d %h+%0d txn %0d: status %0d", op.core, op.amo_op, op.amo_size,
                        op.line, op.amo_offset, op.txn, msg.status);
      stat_amo_status[msg.status]++;
      if (!cfg.has_atomics || op.amo_op > CL2_AMO_MAXU) begin
        if (msg.status != CL2_STATUS_UNSUPP) fail({where, ", UNSUPP expected"});
        return;
      end
      if (misaligned) begin
        if (msg.status != CL2_STATUS_BUS_ERR) fail({where, ", BUS_ERR expected for a misaligned AMO"});
        return;
      end
      case (msg.status)
        CL2_STATUS_OKAY: begin
          int word = op.amo_offset[5:3];
          int lane = op.amo_offset[2] * 32;
          word_t current = record.latest[word*64+:64];
          word_t old = op.amo_size ? current : word_t'(signed'(current[lane+:32]));
          word_t result = amo_apply(op.amo_op, op.amo_size, old, op.amo_data);
          if (value != old) fail($sformatf("%s old value %h, expected %h", where, value, old));
          if (model.holders(op.line) != 0)
            fail($sformatf("%s while %0d L1s hold the line", where, model.holders(op.line)));
          if (op.amo_size) record.latest[word*64+:64] = result;
          else record.latest[word*64+lane+:32] = result[31:0];
          op.amo_old = value;
          stat_amo_ok++;
        end
        CL2_STATUS_BUS_ERR:
        if (req == null || record.fill_errors <= req.fill_errors_at_issue)
          fail({where, " without a failed fill since the request"});
        CL2_STATUS_ECC_ERR: if (!model.poisoned.exists(op.line)) fail({where, " without an uncorrectable word"});
        default: fail({where, " (unexpected status)"});
      endcase
    endfunction

    function void complete_response(rsp_msg msg);
      bank_agent agent = agents[msg.dest];
      msg.due = -1;
      agent.rsp_q.push_back(msg);
    endfunction

    // Messages drain from each core's queue in order, one per cycle. A slot
    // is freed when its message has reached the L1.
    function void deliver_responses();
      foreach (agents[c]) begin
        bank_agent agent = agents[c];
        rsp_msg msg;
        if (agent.rsp_q.size() == 0) continue;
        msg = agent.rsp_q[0];
        if (msg.due < 0) msg.due = now + $urandom_range(cfg.rsp_delay_max, 0);
        if (msg.due > now) continue;
        void'(agent.rsp_q.pop_front());
        if (msg.opcode == CL2_RSP_WB_ACK) begin
          pins.wback_free[c] = 1;
          wback_used[c]--;
        end else begin
          pins.rsp_free[c] = 1;
          slots_used[c]--;
        end
        receive(agent, msg);
      end
      io_deliver();
    endfunction

    function void receive(bank_agent agent, rsp_msg msg);
      cl2_response rsp = new();
      bank_op op = msg.op;
      agent_line rec = agent.at(op.line);
      mesi_t installed;
      rsp.core = agent.id;
      rsp.opcode = msg.opcode;
      rsp.status = msg.status;
      rsp.txn = msg.txn;
      rsp.ctag = msg.ctag;
      rsp.first_half = msg.first_half;
      rsp.data = msg.data;
      rsp.first_cycle = msg.t_first;
      log($sformatf("L1   core %0d receives %s status %0d %h", agent.id, cl2_ref_model::rsp_name(msg.opcode),
                    msg.status, op.line));
      installed = model.response(rsp);
      rec.grant_in_flight = 0;
      if (msg.status == CL2_STATUS_BUS_ERR) stat_bus_err++;
      if (op.opcode == CL2_REQ_CLEAN_UNIQUE && msg.opcode == CL2_RSP_UPGRADE_ACK) stat_upgrade_ack++;
      if (op.opcode == CL2_REQ_CLEAN_UNIQUE && msg.opcode == CL2_RSP_DATA_UNIQUE) stat_upgrade_data++;

      case (msg.opcode)
        CL2_RSP_WB_ACK, CL2_RSP_AMO_RESULT: finish(agent, op);
        default: begin
          ack_item ack = new();
          if (msg.status == CL2_STATUS_OKAY) begin
            case (msg.opcode)
              CL2_RSP_DATA_SHARED: begin
                rec.state = MESI_S;
                rec.data = msg.data;
              end
              CL2_RSP_DATA_UNIQUE: begin
                rec.state = MESI_E;
                rec.data = msg.data;
              end
              default: begin
                if (rec.state == MESI_S) rec.state = MESI_E;
              end
            endcase
            changed[op.line] = 1;
            if (installed != rec.state && installed != MESI_I)
              fail($sformatf("core %0d %h installs %s, model says %s", agent.id, op.line, rec.state.name(),
                             installed.name()));
          end
          ack.line = op.line;
          ack.tracker = msg.ctag[4:0];
          ack.op = op;
          ack.due = now + $urandom_range(cfg.ack_delay_max, 0);
          agent.ack_q.push_back(ack);
          if (rec.state == MESI_E && chance(cfg.store_on_grant_pct)) store(agent.id, op.line);
        end
      endcase
    endfunction

    function void finish(bank_agent agent, bank_op op);
      agent_line rec = agent.at(op.line);
      op.done = 1;
      if (rec.busy == op) rec.busy = null;
      agent.by_txn.delete(int'(op.txn));
      if (!op.is_release) agent.requests--;
    endfunction

    // ACK PORT
    function void monitor_acks();
      foreach (agents[c]) begin
        ack_item ack;
        if (!pins.ack_valid[c]) continue;
        ack = agents[c].ack_q.pop_front();
        tracker_busy[ack.tracker] = 0;
        agents[c].at(ack.line).grant_at_bank = 0;
        model.comp_ack(c, ack.line);
        finish(agents[c], ack.op);
        if (chance(release_after_ack_pct)) begin
          if (store_before_release) store(c, ack.line);
          void'(release_line(c, ack.line));
        end
      end
    endfunction

    function void drive_acks();
      pins.ack_valid = '0;
      foreach (agents[c]) begin
        if (agents[c].ack_q.size() == 0 || agents[c].ack_q[0].due > now + 1) continue;
        pins.ack_valid[c] = 1;
        pins.ack_tracker[c*5+:5] = agents[c].ack_q[0].tracker;
      end
    endfunction

    // SNOOP PORT
    function void monitor_snoops();
      bank_agent agent;
      agent_line rec;
      bit crossed;
      if (!pins.snp_valid || !pins.snp_ready[pins.snp_core]) return;
      agent = agents[pins.snp_core];
      rec = agent.at(pins.snp_addr);
      stat_snoops++;
      log($sformatf("SNP  core %0d %s %h stag %h (L1 %s)", agent.id, pins.snp_opcode ? "SnpInvalidate" : "SnpShared",
                    pins.snp_addr, pins.snp_stag, rec.state.name()));
      if (pins.snp_stag[7:6] != 2'(cfg.bank_id))
        fail($sformatf("snoop tag %h names bank %0d", pins.snp_stag, pins.snp_stag[7:6]));
      if (rec.grant_at_bank)
        fail($sformatf("%s to core %0d for %h crosses a grant awaiting its CompAck", pins.snp_opcode ?
                       "SnpInvalidate" : "SnpShared", agent.id, pins.snp_addr));
      if (rec.snoop_replies != 0)
        fail($sformatf("second snoop to core %0d for %h while the first is unanswered", agent.id, pins.snp_addr));
      // A snoop that the bank decided before it took the core's WriteBack or
      // Evict is still sent, also after the WbAck and after a new request of
      // the line, and the L1 answers it SnpRespI. Its release was the core's
      // reply, so the model is not told of a snoop that comes after the WbAck.
      // A release overtakes at most one snoop, and any later one is an error.
      crossed = rec.state == MESI_I && !rec.grant_at_bank && (rec.release_at_bank || rec.release_acked >= 0);
      if (crossed && rec.release_snooped)
        fail($sformatf("%s to core %0d for %h, which its WriteBack or Evict has already answered", pins.snp_opcode ?
                       "SnpInvalidate" : "SnpShared", agent.id, pins.snp_addr));
      if (crossed) rec.release_snooped = 1;
      rec.stale_snoop = crossed && !rec.release_at_bank;
      if (rec.stale_snoop) stat_stale_snoops++;
      if (pins.snp_opcode == CL2_SNP_INVALIDATE) stat_backinv++;
      snoops_to[agent.id]++;
      agent.snp_full = 1;
      agent.snp_opcode = pins.snp_opcode;
      agent.snp_line = pins.snp_addr;
      agent.snp_stag = pins.snp_stag;
      agent.snp_due = now + ((agent.snoop_delay >= 0) ? agent.snoop_delay : $urandom_range(cfg.snp_delay_max, 1));

      // Let the L1 release or upgrade the line before it sees the snoop, so
      // that its message crosses the snoop on the way to the bank.
      if (rec.busy == null && rec.state != MESI_I && chance(cfg.cross_pct)) begin
        if (rec.state == MESI_S && chance(cu_cross_pct)) begin
          if (request(agent.id, CL2_REQ_CLEAN_UNIQUE, pins.snp_addr, 1'($urandom_range(1, 0))) != null) begin
            stat_crossings++;
            stat_cross_upgrade++;
          end
        end else if (release_line(agent.id, pins.snp_addr)) begin
          stat_crossings++;
          stat_cross_release++;
        end
      end
      if (race_reader >= 0 && race_reader != agent.id && pins.snp_opcode == CL2_SNP_INVALIDATE)
        void'(request(race_reader, CL2_REQ_READ_SHARED, pins.snp_addr, 1'($urandom_range(1, 0))));
    endfunction

    function void deliver_snoops();
      foreach (agents[c]) begin
        bank_agent agent = agents[c];
        agent_line rec;
        srsp_msg msg;
        bit give_up;
        bit [2:0] answer;
        if (!agent.snp_full || agent.snp_due > now || agent.srsp_fifo.size() >= CL2_SRSP_CREDITS) continue;
        // no draw at zero, so the other tests keep their random streams
        give_up = (cfg.snp_inv_pct != 0) && chance(cfg.snp_inv_pct);
        rec = agent.at(agent.snp_line);
        log($sformatf("L1   core %0d takes snoop %h in %s", c, agent.snp_line, rec.state.name()));
        if (!rec.stale_snoop) model.snoop(c, agent.snp_opcode, agent.snp_line);
        msg = new();
        msg.line = agent.snp_line;
        msg.stag = agent.snp_stag;
        msg.data = rec.data;
        case (rec.state)
          MESI_M:
          msg.opcode = (agent.snp_opcode == CL2_SNP_SHARED && !give_up) ? CL2_SRSP_SHARED_DATA : CL2_SRSP_INV_DATA;
          MESI_E:
          if (chance(cfg.e_data_pct))
            msg.opcode = (agent.snp_opcode == CL2_SNP_SHARED && !give_up) ? CL2_SRSP_SHARED_DATA : CL2_SRSP_INV_DATA;
          else msg.opcode = (agent.snp_opcode == CL2_SNP_SHARED && !give_up) ? CL2_SRSP_SHARED : CL2_SRSP_INV;
          MESI_S: msg.opcode = (agent.snp_opcode == CL2_SNP_SHARED) ? CL2_SRSP_SHARED : CL2_SRSP_INV;
          default: msg.opcode = CL2_SRSP_INV;
        endcase

        // An S answer to a SnpInvalidate counts as the I answer, so the L1
        // and the model take that one.
        answer = msg.opcode;
        if (agent.snp_opcode == CL2_SNP_INVALIDATE && rec.state != MESI_I && chance(inval_shared_pct)) begin
          msg.opcode = (answer == CL2_SRSP_INV_DATA) ? CL2_SRSP_SHARED_DATA : CL2_SRSP_SHARED;
          stat_inval_shared++;
        end
        rec.state = (answer inside {CL2_SRSP_SHARED, CL2_SRSP_SHARED_DATA}) ? MESI_S : MESI_I;
        changed[msg.line] = 1;
        model.snoop_response(c, answer, msg.line, msg.data);
        rec.snoop_replies++;
        agent.srsp_fifo.push_back(msg);
        agent.snp_full = 0;
      end
    endfunction

    // SRSP PORT
    function void monitor_srsp();
      bank_agent agent;
      agent_line rec;
      srsp_msg msg;
      if (!pins.srsp_valid) return;
      agent = agents[pins.srsp_core];
      msg = agent.srsp_fifo[0];
      if (!pins.srsp_last) return;
      log($sformatf("SRSP core %0d opcode %0d %h stag %h txn %0d", agent.id, msg.opcode, msg.line, msg.stag, msg.txn));
      agent.srsp_last_beat = now;
      void'(agent.srsp_fifo.pop_front());
      if (msg.opcode inside {CL2_SRSP_WRITEBACK, CL2_SRSP_EVICT} || msg.stray) return;
      rec = agent.at(msg.line);
      rec.snoop_replies--;
    endfunction

    // Its data differs from the line's, so a write of it shows.
    function bit send_stray(int core, bit [2:0] opcode, line_t la, bit [7:0] stag);
      bank_agent agent = agents[core];
      srsp_msg msg;
      if (agent.srsp_fifo.size() >= CL2_SRSP_CREDITS) return 0;
      msg = new();
      msg.opcode = opcode;
      msg.line = la;
      msg.stag = stag;
      msg.data = ~model.latest(la);
      msg.stray = 1;
      log($sformatf("L1   core %0d stray snoop response %0d %h stag %h", core, opcode, la, stag));
      agent.srsp_fifo.push_back(msg);
      return 1;
    endfunction

    function bit two_beats(bit [2:0] opcode);
      return opcode inside {CL2_SRSP_INV_DATA, CL2_SRSP_SHARED_DATA, CL2_SRSP_WRITEBACK};
    endfunction

    function void put_srsp_beat(int core, srsp_msg msg);
      bit last = !two_beats(msg.opcode) || msg.beat == 1;
      pins.srsp_valid = 1;
      pins.srsp_core = 3'(core);
      pins.srsp_opcode = msg.opcode;
      pins.srsp_addr = msg.line;
      pins.srsp_stag = msg.stag;
      pins.srsp_txn = msg.txn;
      pins.srsp_last = last;
      pins.srsp_data = msg.data[msg.beat*CL2_BEAT_W+:CL2_BEAT_W];
      msg.beat++;
      if (last) begin
        srsp_core = -1;
        srsp_cur = null;
      end else begin
        srsp_core = core;
        srsp_cur = msg;
      end
    endfunction

    // One message at a time. A core's ready level is trusted only from the
    // cycle after its previous message ended, because the bank registers it.
    function void drive_srsp();
      int start;
      pins.srsp_valid = 0;
      if (srsp_cur != null) begin
        put_srsp_beat(srsp_core, srsp_cur);
        return;
      end
      if (chance(cfg.srsp_idle_pct)) return;
      start = $urandom_range(CL2_NCORE - 1, 0);
      for (int i = 0; i < CL2_NCORE; i++) begin
        int c = (start + i) % CL2_NCORE;
        bank_agent agent = agents[c];
        if (agent.srsp_fifo.size() == 0 || !pins.srsp_ready[c] || agent.srsp_last_beat >= now) continue;
        agent.srsp_fifo[0].beat = 0;
        put_srsp_beat(c, agent.srsp_fifo[0]);
        return;
      end
    endfunction

    // L1 ACTIONS
    function bank_op request(int core, bit [1:0] opcode, line_t la, bit half);
      bank_agent agent = agents[core];
      agent_line rec = agent.at(la);
      bank_op op;
      cl2_request req;
      int txn = agent.free_txn();
      if (rec.busy != null || txn < 0 || agent.pool.size() >= CL2_REQ_CREDITS) return null;
      if (opcode == CL2_REQ_CLEAN_UNIQUE && rec.state != MESI_S) return null;
      if (opcode == CL2_REQ_READ_SHARED && rec.state != MESI_I) return null;
      if (opcode == CL2_REQ_READ_UNIQUE && !(rec.state inside {MESI_I, MESI_S})) return null;
      op = new();
      op.core = core;
      op.opcode = opcode;
      op.line = la;
      op.half = half;
      op.txn = 6'(txn);
      op.t_create = now;
      op.amo_op = 4'($urandom_range(8, 0));
      op.amo_size = 1'($urandom_range(1, 0));
      op.amo_data = {$urandom(), $urandom()};
      if (opcode == CL2_REQ_AMO) begin
        if (chance(cfg.amo_bad_op_pct)) op.amo_op = 4'($urandom_range(15, 9));
        op.amo_offset = op.amo_size ? {3'($urandom_range(7, 0)), 3'd0} : {4'($urandom_range(15, 0)), 2'd0};
      end
      agent.serial++;
      agent.by_txn[txn] = op;
      agent.pool.push_back(op);
      agent.requests++;
      rec.busy = op;
      req = new();
      req.core = core;
      req.opcode = opcode;
      req.line = la;
      req.txn = op.txn;
      req.amo_op = op.amo_op;
      req.amo_size = op.amo_size;
      req.amo_data = op.amo_data;
      model.request(req);
      return op;
    endfunction

    function bit release_line(int core, line_t la);
      bank_agent agent = agents[core];
      agent_line rec = agent.at(la);
      srsp_msg msg;
      bank_op op;
      int txn = agent.free_txn();
      if (rec.busy != null || rec.state == MESI_I || txn < 0 || agent.srsp_fifo.size() >= CL2_SRSP_CREDITS) return 0;
      op = new();
      op.core = core;
      op.is_release = 1;
      op.writeback = (rec.state == MESI_M);
      op.line = la;
      op.txn = 6'(txn);
      op.t_create = now;
      op.t_p0 = now;
      agent.serial++;
      agent.by_txn[txn] = op;
      rec.busy = op;
      rec.release_at_bank = 1;
      rec.release_snooped = agent.snp_full && agent.snp_line == la;
      msg = new();
      msg.opcode = op.writeback ? CL2_SRSP_WRITEBACK : CL2_SRSP_EVICT;
      msg.line = la;
      msg.txn = op.txn;
      msg.data = rec.data;
      log($sformatf("L1   core %0d %s %h txn %0d", core, op.writeback ? "WriteBack" : "Evict", la, op.txn));
      model.release_line(core, op.writeback, la, op.txn, rec.data);
      rec.state = MESI_I;
      changed[la] = 1;
      agent.srsp_fifo.push_back(msg);
      return 1;
    endfunction

    function void store(int core, line_t la);
      bank_agent agent = agents[core];
      agent_line rec = agent.at(la);
      int word = $urandom_range(WORDS - 1, 0);
      word_t value;
      if (!(rec.state inside {MESI_E, MESI_M})) return;
      value = cl2_ref_model::store_value(core, agent.serial++);
      rec.data[word*64+:64] = value;
      rec.state = MESI_M;
      changed[la] = 1;
      model.store(core, la, word, value);
    endfunction

    function void load(int core, line_t la);
      agent_line rec = agents[core].at(la);
      int word = $urandom_range(WORDS - 1, 0);
      if (rec.state == MESI_I) return;
      model.load(core, la, word, rec.data[word*64+:64]);
    endfunction

    function void random_action(int core);
      bank_agent agent = agents[core];
      line_t la = lines[$urandom_range(lines.size() - 1, 0)];
      agent_line rec = agent.at(la);
      bit half = 1'($urandom_range(1, 0));
      if (rec.busy != null) return;
      case (rec.state)
        MESI_I: begin
          if (agent.requests >= cfg.max_out) return;
          if (chance(cfg.amo_pct)) void'(request(core, CL2_REQ_AMO, la, half));
          else void'(request(core, chance(cfg.read_unique_pct) ? CL2_REQ_READ_UNIQUE : CL2_REQ_READ_SHARED, la, half));
        end
        MESI_S: begin
          if (chance(cfg.load_pct)) load(core, la);
          else if (chance(cfg.clean_unique_pct) && agent.requests < cfg.max_out)
            void'(request(core, chance(cfg.read_unique_s_pct) ? CL2_REQ_READ_UNIQUE : CL2_REQ_CLEAN_UNIQUE, la, half));
          else if (chance(cfg.release_s_pct)) void'(release_line(core, la));
          else return;
        end
        default: begin
          if (chance(cfg.load_pct)) load(core, la);
          else if (chance(cfg.store_pct)) store(core, la);
          else if (chance(rec.state == MESI_M ? cfg.release_m_pct : cfg.release_s_pct)) void'(release_line(core, la));
          else return;
        end
      endcase
      issued_ops++;
    endfunction

    function void agent_actions();
      if (!generating || !pins.init_done) return;
      foreach (agents[c]) begin
        if (!cfg.active[c] || $urandom_range(999, 0) >= cfg.issue_pm) continue;
        random_action(c);
      end
      if ($urandom_range(999, 0) < cfg.mask_pm) write_random_mask();
      if (issued_ops >= cfg.ops) begin
        generating = 0;
        if (cfg.mask_pm != 0) begin
          pins.part_mask = '0;
          mask_write_request = 1;
        end
      end
    endfunction

    // Masks pass through zero (all ways) and single ways on purpose.
    function void write_random_mask();
      int core = $urandom_range(CL2_NCORE, 0);
      bit [15:0] mask;
      case ($urandom_range(3, 0))
        0: mask = 16'h0000;
        1: mask = 16'h0001 << $urandom_range(15, 0);
        2: mask = 16'($urandom());
        default: mask = 16'hFFFF;
      endcase
      pins.part_mask[core*16+:16] = mask;
      mask_write_request = 1;
      log($sformatf("MASK source %0d %h", core, mask));
    endfunction

    // MEMORY SIDE
    function bit write_pending(line_t la);
      foreach (writes[i]) if (writes[i].line == la) return 1;
      return 0;
    endfunction

    function void monitor_axi();
      // AR
      if (pins.ar_valid && pins.ar_ready) begin
        axi_read rd = new();
        foreach (reads[i]) begin
          if (reads[i].mshr == pins.ar_mshr) fail($sformatf("AR reuses MSHR %0d while its read is outstanding",
                                                           pins.ar_mshr));
          if (reads[i].line == pins.ar_line) fail($sformatf("second AR for %h while the first is outstanding",
                                                           pins.ar_line));
        end
        rd.mshr = pins.ar_mshr;
        rd.line = pins.ar_line;
        rd.half = pins.ar_half;
        rd.t_ar = now;
        log($sformatf("AR   %h half %0d mshr %0d", rd.line, rd.half, rd.mshr));
        if (model.geom.bank_of(rd.line) != cfg.bank_id) fail($sformatf("AR for %h of another bank", rd.line));
        reads.push_back(rd);
        foreach (agents[c])
          if (agents[c].lines.exists(rd.line) && agents[c].lines[rd.line].grant_in_flight)
            fail($sformatf("fill AR for %h while a grant of it is on its way to core %0d (inclusion)", rd.line, c));
        foreach (agents[c])
          foreach (agents[c].by_txn[t])
            if (!agents[c].by_txn[t].is_release && agents[c].by_txn[t].line == rd.line && agents[c].by_txn[t].t_ar < 0)
              agents[c].by_txn[t].t_ar = now;
      end

      // R
      if (pins.r_valid) begin
        axi_read rd;
        int index = -1;
        foreach (reads[i]) if (reads[i].mshr == pins.r_mshr) index = i;
        rd = reads[index];
        log($sformatf("R    %h half %0d err %0d last %0d", rd.line, pins.r_half, pins.r_err, pins.r_last));
        if (pins.r_half == rd.half) last_r0_cycle[rd.line] = now;
        rd.sent++;
        if (rd.sent == 2) reads.delete(index);
      end

      // AW and W
      if (pins.aw_valid && pins.aw_ready) begin
        axi_write wr = new();
        wr.line = pins.aw_line;
        log($sformatf("AW   %h", wr.line));
        if (model.geom.bank_of(wr.line) != cfg.bank_id) fail($sformatf("AW for %h of another bank", wr.line));
        writes.push_back(wr);
      end
      if (pins.w_valid && pins.w_ready) begin
        axi_write wr;
        if (w_index >= writes.size()) fail("W beat before its AW");
        else begin
          wr = writes[w_index];
          wr.data[wr.beats*CL2_BEAT_W+:CL2_BEAT_W] = pins.w_data;
          wr.beats++;
          if (pins.w_last != (wr.beats == 2)) fail("WLAST not on the second W beat");
          if (wr.beats == 2) w_index++;
        end
      end
    endfunction

    function void drive_axi();
      axi_read pick;
      int due_count = 0;

      // issue held writes and reads to memory in order
      for (int i = 0; i < writes.size(); i++) begin
        axi_write wr = writes[i];
        bit older = 0;
        for (int j = 0; j < i; j++) if (writes[j].line == wr.line) older = 1;
        if (!wr.issued && !older) begin
          model.mem_write_address(wr.line);
          wr.issued = 1;
        end
        if (wr.issued && wr.beats == 2 && wr.t_b < 0) begin
          model.mem_write(wr.line, wr.data);
          wr.t_b = now + $urandom_range(cfg.b_lat_max, 1);
        end
      end
      for (int i = 0; i < writes.size(); i++) begin
        if (writes[i].t_b >= 0 && writes[i].t_b <= now) begin
          model.mem_write_response(writes[i].line);
          writes.delete(i);
          w_index--;
          break;
        end
      end
      foreach (reads[i]) begin
        axi_read rd = reads[i];
        if (rd.issued || write_pending(rd.line) || hold_line.exists(rd.line)) continue;
        rd.issued = 1;
        rd.data = model.mem_read(rd.line);
        rd.t_next = now + ((fixed_latency >= 0) ? fixed_latency : $urandom_range(cfg.r_lat_max, cfg.r_lat_min));
        rd.close = !chance(cfg.r_gap_pct);
        if (force_err.exists(rd.line)) begin
          rd.err[0] = force_err[rd.line][0];
          rd.err[1] = force_err[rd.line][1];
          rd.dec = force_dec.exists(rd.line);
          force_err.delete(rd.line);
          force_dec.delete(rd.line);
        end else if (chance(cfg.r_err_pct)) begin
          int kind = $urandom_range(3, 0);
          rd.err[0] = (kind == 2 || kind == 3);
          rd.err[1] = (kind != 2);
        end
        if (rd.err[1] && !rd.err[0]) stat_err_beat1++;
      end

      // R beat: a beat 1 promised for the next cycle goes first
      pins.r_valid = 0;
      if (r_cur != null) begin
        pick = r_cur;
        r_cur = null;
      end else begin
        axi_read due[$];
        foreach (reads[i]) if (reads[i].issued && reads[i].t_next <= now + 1 && reads[i].sent < 2) due.push_back(reads[i]);
        if (due.size() != 0) begin
          pick = chance(cfg.interleave_pct) ? due[$urandom_range(due.size() - 1, 0)] : due[0];
        end
      end
      if (pick != null) begin
        int beat = pick.sent;
        bit half = pick.half ^ 1'(beat);
        pins.r_valid = 1;
        pins.r_mshr = pick.mshr;
        pins.r_half = half;
        pins.r_last = (beat == 1);
        pins.r_err = pick.err[beat];
        pins.r_dec = pick.err[beat] && pick.dec;
        pins.r_data = pick.err[beat] ? ~pick.data[half*CL2_BEAT_W+:CL2_BEAT_W] : pick.data[half*CL2_BEAT_W+:CL2_BEAT_W];
        if (pick.err[beat] && !pick.err_noted) begin
          pick.err_noted = 1;
          model.fill_error(pick.line);
          stat_fill_err++;
          if (fill_err_pending.exists(pick.line)) fill_err_pending[pick.line]++;
          else fill_err_pending[pick.line] = 1;
        end
        if (beat == 0) begin
          if (pick.close) r_cur = pick;
          else begin
            pick.t_next = now + 2 + $urandom_range(cfg.r_gap_max, 1);
            stat_r_gaps++;
          end
        end
      end

      pins.ar_ready = chance(cfg.ar_ready_pct);
      pins.aw_ready = chance(cfg.aw_ready_pct);
      pins.w_ready = chance(cfg.w_ready_pct);
    endfunction

    // MAINTENANCE PORT
    // The offer stays on the port until the bank takes it.
    function void monitor_maintenance();
      if (pins.mnt_take) begin
        if (!pins.mnt_valid) fail("bank_mnt_take without an offer");
        if (!pins.init_done) fail("maintenance operation taken before tag initialization");
        mnt_taken++;
        pins.mnt_valid = 0;
      end
      if (pins.mnt_done) begin
        mnt_done_count++;
        if (mnt_done_count > mnt_taken) fail("bank_mnt_done without an operation taken");
        mnt_last_status = pins.mnt_status;
        if (pins.mnt_status == CL2_STATUS_ECC_ERR && (!cfg.has_ecc || ecc_allow.num() == 0))
          fail("maintenance status ECC_ERR with no error injected");
        else if (!(pins.mnt_status inside {CL2_STATUS_OKAY, CL2_STATUS_ECC_ERR}))
          fail($sformatf("maintenance status %0d", pins.mnt_status));
      end
      if (pins.scrub_pass) scrub_passes++;
    endfunction

    // MISS AND MSHR REPORTS
    function void monitor_events();
      if (pins.mshr_used > CL2_MSHRS) fail($sformatf("bank_mshr_used %0d above %0d", pins.mshr_used, CL2_MSHRS));
      if (!pins.miss_valid) return;
      stat_miss_events++;
      if (!miss_reports.exists(pins.miss_line)) miss_reports[pins.miss_line] = 0;
      miss_reports[pins.miss_line]++;
      miss_report_core[pins.miss_line] = pins.miss_core;
      if (model.geom.bank_of(pins.miss_line) != cfg.bank_id)
        fail($sformatf("miss reported for %h of another bank", pins.miss_line));
    endfunction

    // ERROR EVENTS
    function void monitor_errors();
      for (int port = 0; port < 4; port++) begin
        bit [2:0] kind = pins.err_type[port*3+:3];
        line_t la = pins.err_line[port*38+:38];
        bit [7:0] syndrome = pins.err_syndrome[port*8+:8];
        if (!pins.err_valid[port]) continue;
        log($sformatf("ERR  port %0d type %0d %h", port, kind, la));
        case (port)
          0: if (!(kind inside {CL2_ERR_ECC_CORR, CL2_ERR_ECC_UNCORR}))
            fail($sformatf("error type %0d on the data-array port", kind));
          1: if (kind != CL2_ERR_FILL_BUS) fail($sformatf("error type %0d on the fill port", kind));
          2: if (kind != CL2_ERR_PROTOCOL) fail($sformatf("error type %0d on the protocol port", kind));
          default: if (!(kind inside {CL2_ERR_ECC_CORR, CL2_ERR_ECC_UNCORR}))
            fail($sformatf("error type %0d on the victim RAM port", kind));
        endcase
        case (kind)
          CL2_ERR_FILL_BUS: begin
            if (!fill_err_pending.exists(la) || fill_err_pending[la] == 0)
              fail($sformatf("fill bus error logged for %h, no failed fill outstanding", la));
            else fill_err_pending[la]--;
            if (syndrome != 0) fail("fill bus error with a non-zero syndrome");
          end
          CL2_ERR_PROTOCOL: fail($sformatf("protocol error logged for %h, every L1 agent is compliant", la));
          CL2_ERR_ECC_CORR, CL2_ERR_ECC_UNCORR: begin
            if (!cfg.has_ecc) fail($sformatf("ECC event for %h in a build without ECC", la));
            else if (!ecc_allow.exists(la)) fail($sformatf("ECC event type %0d for %h with no error injected", kind, la));
            if (port == 3) begin
              if (!victim_ram_events.exists(la)) victim_ram_events[la] = '{0, 0, 0};
              victim_ram_events[la][kind == CL2_ERR_ECC_CORR ? 0 : 1]++;
              victim_ram_syndrome[la] = syndrome;
            end else begin
              if (!ecc_events.exists(la)) ecc_events[la] = '{0, 0, 0};
              ecc_events[la][kind == CL2_ERR_ECC_CORR ? 0 : 1]++;
              if (syndrome == 0) ecc_events[la][2]++;
            end
          end
          default: fail($sformatf("error event type %0d for %h with no error injected", kind, la));
        endcase
      end
    endfunction

    // WATCHDOGS
    function void watchdog();
      if (now % 64 != 0) return;
      foreach (agents[c])
        foreach (agents[c].by_txn[t]) begin
          bank_op op = agents[c].by_txn[t];
          if (now - op.t_create > cfg.progress_limit)
            fail($sformatf("no progress: core %0d %s %h txn %0d since cycle %0d (P0 %0d, response %0d)", c,
                           op.is_release ? (op.writeback ? "WriteBack" : "Evict") :
                           cl2_ref_model::req_name(op.opcode), op.line, op.txn, op.t_create, op.t_p0, op.t_grant));
        end
      model.check_backinv(0);
    endfunction

    // RESET
    // Everything in flight is dropped. Memory keeps what was written.
    function void reset();
      bit [9*16-1:0] mask = pins.part_mask;
      model.reset();
      foreach (agents[c]) begin
        agents[c] = new();
        agents[c].id = c;
      end
      pins = new();
      pins.part_mask = mask;
      rspd_open = null;
      foreach (slots_used[d]) slots_used[d] = 0;
      foreach (wback_used[d]) wback_used[d] = 0;
      foreach (tracker_busy[t]) tracker_busy[t] = 0;
      srsp_core = -1;
      srsp_cur = null;
      reads.delete();
      writes.delete();
      w_index = 0;
      r_cur = null;
      hold_line.delete();
      force_err.delete();
      force_dec.delete();
      fill_err_pending.delete();
    endfunction

    // QUIESCENCE AND END CHECKS
    function bit quiet();
      foreach (agents[c]) if (!agents[c].quiet()) return 0;
      return reads.size() == 0 && writes.size() == 0 && rspd_open == null && srsp_cur == null && io_quiet();
    endfunction

    function int release_all();
      int left = 0;
      foreach (agents[c])
        foreach (agents[c].lines[la])
          if (agents[c].lines[la].state != MESI_I) begin
            left++;
            void'(release_line(c, la));
          end
      return left;
    endfunction

    function void final_checks();
      model.final_check();
      foreach (slots_used[d]) if (slots_used[d] != 0) fail($sformatf("core %0d still has %0d slots used", d, slots_used[d]));
      foreach (wback_used[d]) if (wback_used[d] != 0) fail($sformatf("core %0d still has %0d WbAck slots used", d, wback_used[d]));
      foreach (tracker_busy[t]) if (tracker_busy[t]) fail($sformatf("tracker %0d still busy at the end", t));
      foreach (fill_err_pending[la])
        if (fill_err_pending[la] != 0) fail($sformatf("failed fill of %h never logged", la));
      if (model.errors != 0 && !failed) fail(model.first_error);
    endfunction

    function void report();
      int count = 0;
      int low = -1;
      int high = 0;
      longint sum = 0;
      model.report();
      foreach (lat_hist[l]) begin
        if (low < 0) low = l;
        high = l;
        count += lat_hist[l];
        sum += longint'(l) * lat_hist[l];
      end
      if (count != 0)
        $display("BANK P0 to first response beat: %0d responses, min %0d, mean %0d, max %0d cycles", count, low,
                 int'(sum / count), high);
      $display("BANK snoops=%0d (SnpInvalidate %0d) snoops_after_wback=%0d cycles=%0d", stat_snoops, stat_backinv,
               stat_stale_snoops, now);
      $display("BANK crossings: release=%0d cleanunique=%0d; CleanUnique answered UpgradeAck=%0d DataUnique=%0d",
               stat_cross_release, stat_cross_upgrade, stat_upgrade_ack, stat_upgrade_data);
      if (stat_amo_control != 0) $display("BANK AmoResult on the control port: %0d", stat_amo_control);
      if (stat_amo_status.sum() != 0)
        $display("BANK AMO results: OKAY=%0d BUS_ERR=%0d ECC_ERR=%0d UNSUPP=%0d", stat_amo_status[0],
                 stat_amo_status[1], stat_amo_status[2], stat_amo_status[3]);
      $display("BANK fills: failed=%0d beat1_only=%0d gaps=%0d bus_err_grants=%0d", stat_fill_err, stat_err_beat1,
               stat_r_gaps, stat_bus_err);
    endfunction
  endclass

endpackage
