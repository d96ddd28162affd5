package cl2_feat_tests_pkg;

  import cl2_ref_pkg::*;
  import cl2_axi_pkg::*;
  import cl2_l1_pkg::*;
  import cl2_env_pkg::*;
  import cl2_ecc_pkg::*;
  import cl2_io_agent_pkg::*;

  // REGISTERS AND LOG TYPES
  localparam bit [11:0] REG_CNT_ECC_CORR = 12'h090;
  localparam bit [11:0] REG_CNT_ECC_UNCORR = 12'h094;
  localparam bit [11:0] REG_CNT_PROTO_ERR = 12'h09C;
  localparam bit [11:0] REG_MNT_CMD = 12'h100;
  localparam bit [11:0] REG_MNT_STATUS = 12'h104;
  localparam bit [11:0] REG_MNT_ADDR_LO = 12'h108;
  localparam bit [11:0] REG_MNT_ADDR_HI = 12'h10C;
  localparam bit [11:0] REG_MNT_ROW = 12'h110;
  localparam bit [11:0] REG_FLUSH_CTRL = 12'h120;
  localparam bit [11:0] REG_FLUSH_PROGRESS = 12'h124;

  localparam bit [2:0] MNT_CLEAN_ADDR = 3'd0;
  localparam bit [2:0] MNT_CLEAN_INV_ADDR = 3'd1;
  localparam bit [2:0] MNT_CLEAN_WAY = 3'd2;
  localparam bit [2:0] MNT_CLEAN_INV_WAY = 3'd3;
  localparam bit [31:0] INT_MNT_DONE = 32'h20;
  localparam bit [31:0] INT_FLUSH_DONE = 32'h40;

  localparam bit [2:0] LOG_ECC_CORR = 3'd1;
  localparam bit [2:0] LOG_ECC_UNCORR = 3'd2;
  localparam bit [2:0] LOG_FILL_BUS = 3'd3;
  localparam bit [2:0] LOG_WB_BUS = 3'd4;

  // One AMO sent by a test and its AmoResult
  class cl2_amo_call;
    int core;
    line_t line;
    cl2_l1_request entry;
    bit done;
    bit [1:0] status;
    word_t old;
  endclass

  class cl2_snoop_seen;
    longint cycle;
    int core;
    bit opcode;
    line_t line;
  endclass

  class cl2_err_regs;
    bit [31:0] status;
    bit [31:0] info;
    bit [43:0] addr;
    bit [31:0] corrected;
    bit [31:0] uncorrectable;
    bit [31:0] bus;
    bit [31:0] protocol;
  endclass

  class cl2_feat_tests;
    cl2_env env;
    cl2_geometry geom;
    cl2_ref_model model;
    cl2_ecc_injector ecc;
    cl2_io_agent io;
    cl2_io_gen io_gen;
    int next_tag = 20000;

    // AMO FIELDS THE AGENT CANNOT DRIVE
    // The agent sends AMOs at PA[2:0] = 0 with operations 0 to 8. With
    // random_fields set, the low address bits and now and then an unknown
    // operation are chosen here for its own AMOs.
    bit random_fields;
    int misaligned_pct = 4;
    int unknown_op_pct = 2;

    cl2_amo_call calls[$];
    cl2_snoop_seen snoops[$];

    // FLUSH WATCH
    // The dirty lines and their data are taken in the cycle the FLUSH_CTRL
    // write completes, and checked against memory when irq rises with only
    // the flush-done interrupt enabled.
    bit last_irq;
    longint irq_rise = -1;
    bit flush_watch;
    bit flush_started;
    bit flush_checked;
    longint flush_start_cycle;
    line_data_t flush_dirty[line_t];
    bit flush_amo_lines[line_t];
    line_t flush_in_flight[$];  // written data still on its way to memory at the end
    int flush_lines_checked;

    function new(cl2_env env, cl2_ecc_access door);
      this.env = env;
      geom = env.geom;
      model = env.model;
      ecc = new(door, geom, env.build.has_ecc);
      io = new(env.io.vif, model);
      io_gen = new();
    endfunction

    function bit owns(string name);
      case (name)
        "amo_ops", "amo_status", "amo_owner", "amo_race", "amo_serial", "amo_fill_error", "amo_random", "amo_mix",
        "ecc_hit", "ecc_double", "ecc_victim", "ecc_amo", "ecc_random", "ecc_random_mix", "ecc_paths", "ecc_clean_victim", "ecc_scrub", "ecc_off", "ecc_owner_data",
        "io_bursts", "io_random", "io_cases", "io_reset",
        "mnt_ops", "mnt_corner", "mnt_busy", "mnt_reset", "mnt_cex_4", "mnt_regs", "mnt_random",
        "flush_random", "flush_idle",
        "mnt_end_random", "mnt_write_error", "flush_io_writes", "mnt_way_miss", "mnt_long_b",
        "mnt_set_victim", "mnt_installed_victim",
        "ecc_owner_log", "io_mixed_fill_error", "counter_holes",
        "flush_write_error",
        "perf_regs", "perf_counts",
        "errlog_two_banks",
        "pf_stride", "pf_backoff", "pf_random":
        return 1;
        "ecc_victim_ram", "ecc_victim_take", "ecc_victim_ram_single", "ecc_victim_ram_mnt": return 1;
        "amo_unsupp_race", "mask_fill_error", "loaded_hit_io_write", "loaded_hit_flush", "hot_line": return 1;
        "stress_wb_snoop", "stress_upgrade_backinv", "stress_io_partial", "stress_amo_owned", "stress_pinned_set",
            "stress_ecc_victim":
        return 1;
        "cov_io_shapes", "cov_mnt_states":
        return 1;
        "spec_victim_take", "spec_loaded_hit_scrub", "spec_loaded_hit_prefetch", "spec_mnt_miss_race",
            "spec_reset_busy", "spec_loaded_hit_shared", "spec_stray_release",
            "spec_pf_fill_error", "spec_pf_meet", "spec_amo_victim", "spec_mnt_meet", "spec_io_merge_ecc",
            "spec_reset_units", "spec_pf_mix":
        return 1;
        "regs_reset", "errlog_irq", "errlog_banks", "io_id_chains", "io_write_flags", "io_sparse_strobes": return 1;
        "probe_mshr_full", "probe_pinned_mshr", "probe_wb_race", "probe_rsp_pressure", "probe_mnt_mix",
            "probe_chain_evict":
        return 1;
        "io_slots_full", "io_strobe_shapes", "io_same_line_ids", "io_w_timing", "io_slot_owned": return 1;
        "link_first_credit", "stray_snp_resp", "apb_read_pwdata": return 1;
        "early_snp_resp": return 1;
        "overtaken_snp": return 1;
        "snoop_order": return 1;
        "way15_waiters", "way15_pinned", "snoop_s_to_invalidate", "snoop_shared_resp_i", "pf_cover_lowered": return 1;
        default: return 0;
      endcase
    endfunction

    task run(string name);
      env.io = io;
      case (name)
        "amo_ops": test_amo_ops();
        "amo_status": test_amo_status();
        "amo_owner": test_amo_owner();
        "amo_race": test_amo_race();
        "amo_serial": test_amo_serial();
        "amo_fill_error": test_amo_fill_error();
        "amo_random": test_amo_random();
        "amo_mix": test_amo_mix();
        "ecc_hit": test_ecc_hit();
        "ecc_double": test_ecc_double();
        "ecc_victim": test_ecc_victim();
        "ecc_amo": test_ecc_amo();
        "ecc_random": test_ecc_random();
        "ecc_random_mix": test_ecc_random_mix();
        "ecc_paths": test_ecc_paths();
        "ecc_clean_victim": test_ecc_clean_victim();
        "ecc_scrub": test_ecc_scrub();
        "ecc_off": test_ecc_off();
        "ecc_owner_data": test_ecc_owner_data();
        "io_bursts": test_io_bursts();
        "io_random": test_io_random();
        "io_cases": test_io_cases();
        "io_reset": test_io_reset();
        "mnt_ops": test_mnt_ops();
        "mnt_corner": test_mnt_corner();
        "mnt_busy": test_mnt_busy();
        "mnt_reset": test_mnt_reset();
        "flush_random": test_flush_random();
        "flush_idle": test_flush_idle();
        "mnt_cex_4": test_mnt_cex_4();
        "mnt_regs": test_mnt_regs();
        "mnt_random": test_mnt_random();
        "mnt_end_random": test_mnt_end_random();
        "mnt_write_error": test_mnt_write_error();
        "flush_io_writes": test_flush_io_writes();
        "mnt_way_miss": test_mnt_way_miss();
        "mnt_long_b": test_mnt_long_b();
        "mnt_set_victim": test_mnt_set_victim();
        "mnt_installed_victim": test_mnt_installed_victim();
        "ecc_owner_log": test_ecc_owner_log();
        "io_mixed_fill_error": test_io_mixed_fill_error();
        "counter_holes": test_counter_holes();
        "flush_write_error": test_flush_write_error();
        "perf_regs": test_perf_regs();
        "perf_counts": test_perf_counts();
        "errlog_two_banks": test_errlog_two_banks();
        "pf_stride": test_pf_stride();
        "pf_backoff": test_pf_backoff();
        "pf_random": test_pf_random();
        "ecc_victim_ram": test_ecc_victim_ram();
        "ecc_victim_take": test_ecc_victim_take();
        "ecc_victim_ram_single": test_ecc_victim_ram_single();
        "ecc_victim_ram_mnt": test_ecc_victim_ram_mnt();
        "amo_unsupp_race": test_amo_unsupp_race();
        "mask_fill_error": test_mask_fill_error();
        "loaded_hit_io_write": test_loaded_hit_io_write();
        "loaded_hit_flush": test_loaded_hit_flush();
        "hot_line": test_hot_line();
        "stress_wb_snoop", "stress_upgrade_backinv", "stress_io_partial", "stress_amo_owned", "stress_pinned_set",
            "stress_ecc_victim":
        run_stress(name);
        "cov_io_shapes": test_cov_io_shapes();
        "cov_mnt_states": test_cov_mnt_states();
        "spec_victim_take": test_spec_victim_take();
        "spec_loaded_hit_scrub": test_spec_loaded_hit_scrub();
        "spec_loaded_hit_prefetch": test_spec_loaded_hit_prefetch();
        "spec_mnt_miss_race": test_spec_mnt_miss_race();
        "spec_reset_busy": test_spec_reset_busy();
        "spec_loaded_hit_shared": test_spec_loaded_hit_shared();
        "spec_stray_release": test_spec_stray_release();
        "spec_pf_fill_error": test_spec_pf_fill_error();
        "spec_pf_meet": test_spec_pf_meet();
        "spec_amo_victim": test_spec_amo_victim();
        "spec_mnt_meet": test_spec_mnt_meet();
        "spec_io_merge_ecc": test_spec_io_merge_ecc();
        "spec_reset_units": test_spec_reset_units();
        "spec_pf_mix": test_spec_pf_mix();
        "regs_reset": test_regs_reset();
        "errlog_irq": test_errlog_irq();
        "errlog_banks": test_errlog_banks();
        "io_id_chains": test_io_id_chains();
        "io_write_flags": test_io_write_flags();
        "io_sparse_strobes": test_io_sparse_strobes();
        "probe_mshr_full", "probe_pinned_mshr", "probe_wb_race", "probe_rsp_pressure", "probe_mnt_mix":
        run_probe(name);
        "probe_chain_evict": test_probe_chain_evict();
        "io_slots_full": test_io_slots_full();
        "io_strobe_shapes": test_io_strobe_shapes();
        "io_same_line_ids": test_io_same_line_ids();
        "io_w_timing": test_io_w_timing();
        "io_slot_owned": test_io_slot_owned();
        "link_first_credit": test_link_first_credit();
        "stray_snp_resp": test_stray_snp_resp();
        "early_snp_resp": test_early_snp_resp();
        "overtaken_snp": test_overtaken_snp();
        "snoop_order": test_snoop_order();
        "apb_read_pwdata": test_apb_read_pwdata();
        "way15_waiters": test_way15_waiters();
        "way15_pinned": test_way15_pinned();
        "snoop_s_to_invalidate": test_snoop_s_to_invalidate();
        "snoop_shared_resp_i": test_snoop_shared_resp_i();
        "pf_cover_lowered": test_pf_cover_lowered();
        default: env.fail({"unknown test ", name});
      endcase
    endtask

    // HELPERS
    function int arg(string name, int fallback);
      int value;
      if ($value$plusargs({name, "=%d"}, value)) return value;
      return fallback;
    endfunction

    function void fail(string message);
      env.fail(message);
    endfunction

    function line_t fresh_line(int bank, int set);
      return geom.line_of(bank, set, longint'(next_tag++));
    endfunction

    function void set_latency(int low, int high);
      foreach (env.mems[p]) begin
        env.mems[p].min_latency = low;
        env.mems[p].max_latency = high;
      end
    endfunction

    task bring_up();
      env.start();
      env.wait_credits();
      model.amo_checks = 1;
      model.amo_unit = env.build.has_atomics;
      fork
        watch();
      join_none
      env.apb.write(REG_INT_ENABLE, 32'h1F);
    endtask

    task load(int core, line_t la, int word = 0);
      env.agents[core].push(l1_op(OP_LOAD, la, word));
    endtask

    task store(int core, line_t la, int word = 0);
      env.agents[core].push(l1_op(OP_STORE, la, word));
    endtask

    task evict(int core, line_t la);
      env.agents[core].push(l1_op(OP_EVICT, la));
    endtask

    task evict_all();
      foreach (env.agents[c]) foreach (env.agents[c].state[la]) evict(c, la);
      env.wait_idle();
    endtask

    // Last completed request of a core, which must be for the line
    function cl2_l1_request last(int core, line_t la);
      cl2_l1_request entry;
      if (env.agents[core].done.size() == 0) fail($sformatf("core %0d completed nothing", core));
      entry = env.agents[core].done[$];
      if (entry.req.line != la) fail($sformatf("core %0d last completed %h, not %h", core, entry.req.line, la));
      return entry;
    endfunction

    function int memory_writes();
      return env.mems[0].writes_done + env.mems[1].writes_done;
    endfunction

    function longint fills();
      return env.mems[0].fills + env.mems[1].fills;
    endfunction

    function int snoops_to(line_t la, int core = -1, int opcode = -1);
      int count = 0;
      foreach (snoops[i])
        if (snoops[i].line == la && (core < 0 || snoops[i].core == core) && (opcode < 0 || snoops[i].opcode == opcode))
          count++;
      return count;
    endfunction

    // A line no L1 holds, with nothing in flight at any port
    function bit quiet(line_t la);
      foreach (env.agents[c]) begin
        cl2_l1_agent agent = env.agents[c];
        if (agent.busy.exists(la) || agent.releasing.exists(la)) return 0;
        foreach (agent.snoops[i]) if (agent.snoops[i].line == la) return 0;
        foreach (agent.srsp_queue[i]) if (agent.srsp_queue[i].line == la) return 0;
        if (agent.srsp_current != null && agent.srsp_current.line == la) return 0;
        foreach (agent.acks[i]) if (agent.acks[i].line == la) return 0;
      end
      foreach (env.mems[p]) begin
        cl2_axi_memory mem = env.mems[p];
        foreach (mem.reads[i]) if (mem.reads[i].line == la) return 0;
        if (mem.current != null && mem.current.line == la) return 0;
        foreach (mem.writes[i]) if (mem.writes[i].line == la) return 0;
        foreach (mem.responses[i]) if (mem.responses[i].line == la) return 0;
        if (mem.b_current != null && mem.b_current.line == la) return 0;
      end
      return 1;
    endfunction

    // REQUEST PATCHING AND OBSERVATION
    // Runs after the agents have driven the port and before the clock edge
    task watch();
      forever begin
        @(negedge env.sys.clk);
        #1;
        foreach (env.agents[c]) patch_request(c);
        #2;
        foreach (env.agents[c]) observe(c);
        watch_flush();
      end
    endtask

    function void patch_request(int core);
      virtual cl2_core_if vif = env.agents[core].vif;
      cl2_request req;
      if (env.in_reset || !(vif.req_valid && vif.req_opcode == CL2_REQ_AMO)) return;
      if (!env.agents[core].by_txn.exists(int'(vif.req_txn))) return;
      req = env.agents[core].by_txn[int'(vif.req_txn)].req;
      if (!req.amo_offset_set) begin
        bit [2:0] low = 0;
        if (random_fields) begin
          if (!req.amo_size) low = $urandom_range(1) ? 3'd4 : 3'd0;
          if ($urandom_range(99) < misaligned_pct)
            do low = 3'($urandom_range(7)); while (req.amo_size ? low == 0 : low[1:0] == 0);
          if ($urandom_range(99) < unknown_op_pct) req.amo_op = 4'($urandom_range(15, 9));
        end
        req.amo_offset = {vif.req_addr[5:3], low};
        req.amo_offset_set = 1;
      end
      if (flush_started) flush_amo_lines[req.line] = 1;
      vif.req_addr[2:0] = req.amo_offset[2:0];
      vif.req_amo_op = req.amo_op;
    endfunction

    function void observe(int core);
      virtual cl2_core_if vif = env.agents[core].vif;
      if (env.in_reset) return;
      if (vif.snp_valid) begin
        cl2_snoop_seen seen = new();
        seen.cycle = env.cycle;
        seen.core = core;
        seen.opcode = vif.snp_opcode;
        seen.line = vif.snp_addr;
        snoops.push_back(seen);
      end
      if (vif.rsp_valid && vif.rsp_opcode == CL2_RSP_AMO_RESULT && env.agents[core].by_txn.exists(int'(vif.rsp_txn))) begin
        cl2_l1_request entry = env.agents[core].by_txn[int'(vif.rsp_txn)];
        foreach (calls[i])
          if (calls[i].entry == entry) begin
            calls[i].done = 1;
            calls[i].status = vif.rsp_status;
            calls[i].old = vif.rsp_data[63:0];
            calls.delete(i);
            break;
          end
      end
    endfunction

    // AMO SENDING
    task automatic amo(int core, line_t la, bit [3:0] op, bit size, int offset, word_t operand, output cl2_amo_call call);
      cl2_l1_agent agent = env.agents[core];
      cl2_request req;
      while (agent.busy.exists(la) || agent.releasing.exists(la) || agent.free_req_txn.size() == 0) env.wait_cycles(1);
      agent.send_request(l1_op(OP_AMO, la, offset / 8), CL2_REQ_AMO);
      req = agent.busy[la].req;
      req.amo_op = op;
      req.amo_size = size;
      req.amo_data = operand;
      req.amo_offset = 6'(offset);
      req.amo_offset_set = 1;
      call = new();
      call.core = core;
      call.line = la;
      call.entry = agent.busy[la];
      calls.push_back(call);
    endtask

    // Old value and new word of an AMO on the current value of a quiet line
    function word_t predict(line_t la, bit [3:0] op, bit size, int offset, word_t operand, output word_t new_word);
      word_t old;
      new_word = cl2_ref_model::amo_apply(op, size, offset[2], operand, model.latest(la)[(offset/8)*64+:64], old);
      return old;
    endfunction

    // Status expected for an aligned AMO with a known operation on a good line
    function bit [1:0] okay_status();
      return env.build.has_atomics ? CL2_STATUS_OKAY : CL2_STATUS_UNSUPP;
    endfunction

    function void expect_call(cl2_amo_call call, bit [1:0] status, string what, word_t old = 0, bit check_old = 0);
      if (!call.done) fail({what, ": no AmoResult"});
      if (call.status != status) fail($sformatf("%s: AmoResult status %0d, expected %0d", what, call.status, status));
      if (check_old && status == CL2_STATUS_OKAY && call.old != old)
        fail($sformatf("%s: old value %h, expected %h", what, call.old, old));
    endfunction

    // Known answers of the A extension, checked before the model uses its ALU
    function void alu_row(int row, bit [3:0] op, bit size, bit upper, word_t operand, word_t value, word_t new_value,
                          word_t old_value);
      word_t old;
      word_t result = cl2_ref_model::amo_apply(op, size, upper, operand, value, old);
      if (result != new_value || old != old_value)
        fail($sformatf("model ALU row %0d: new %h old %h, expected %h %h", row, result, old, new_value, old_value));
    endfunction

    function void check_alu();
      alu_row(0, CL2_AMO_SWAP, 1, 0, 64'hAABB_CCDD_0011_2233, 64'h1122_3344_5566_7788, 64'hAABB_CCDD_0011_2233,
              64'h1122_3344_5566_7788);
      alu_row(1, CL2_AMO_SWAP, 0, 1, 64'hFFFF_FFFF_8000_0001, 64'h1122_3344_5566_7788, 64'h8000_0001_5566_7788,
              64'h0000_0000_1122_3344);
      alu_row(2, CL2_AMO_ADD, 0, 0, 64'h0000_0000_0000_0001, 64'h0000_0000_7FFF_FFFF, 64'h0000_0000_8000_0000,
              64'h0000_0000_7FFF_FFFF);
      alu_row(3, CL2_AMO_ADD, 0, 1, 64'hDEAD_BEEF_0000_0001, 64'hFFFF_FFFF_0000_0005, 64'h0000_0000_0000_0005,
              64'hFFFF_FFFF_FFFF_FFFF);
      alu_row(4, CL2_AMO_ADD, 1, 0, 64'h0000_0000_0000_0002, 64'hFFFF_FFFF_FFFF_FFFF, 64'h0000_0000_0000_0001,
              64'hFFFF_FFFF_FFFF_FFFF);
      alu_row(5, CL2_AMO_AND, 1, 0, 64'hF0F0_F0F0_F0F0_F0F0, 64'hFF00_FF00_FF00_FF00, 64'hF000_F000_F000_F000,
              64'hFF00_FF00_FF00_FF00);
      alu_row(6, CL2_AMO_OR, 0, 0, 64'h1234_5678_0000_00F0, 64'hAAAA_AAAA_0000_000F, 64'hAAAA_AAAA_0000_00FF,
              64'h0000_0000_0000_000F);
      alu_row(7, CL2_AMO_XOR, 1, 0, 64'hFFFF_0000_FFFF_0000, 64'h0F0F_0F0F_0F0F_0F0F, 64'hF0F0_0F0F_F0F0_0F0F,
              64'h0F0F_0F0F_0F0F_0F0F);
      alu_row(8, CL2_AMO_MIN, 0, 0, 64'h0000_0000_0000_0001, 64'h0000_0000_FFFF_FFFF, 64'h0000_0000_FFFF_FFFF,
              64'hFFFF_FFFF_FFFF_FFFF);
      alu_row(9, CL2_AMO_MINU, 0, 0, 64'h0000_0000_0000_0001, 64'h0000_0000_FFFF_FFFF, 64'h0000_0000_0000_0001,
              64'hFFFF_FFFF_FFFF_FFFF);
      alu_row(10, CL2_AMO_MAX, 0, 1, 64'h0000_0000_7FFF_FFFF, 64'h8000_0000_0000_0000, 64'h7FFF_FFFF_0000_0000,
              64'hFFFF_FFFF_8000_0000);
      alu_row(11, CL2_AMO_MAXU, 0, 1, 64'h0000_0000_7FFF_FFFF, 64'h8000_0000_0000_0000, 64'h8000_0000_0000_0000,
              64'hFFFF_FFFF_8000_0000);
      alu_row(12, CL2_AMO_MIN, 1, 0, 64'h0000_0000_0000_0000, 64'h8000_0000_0000_0000, 64'h8000_0000_0000_0000,
              64'h8000_0000_0000_0000);
      alu_row(13, CL2_AMO_MINU, 1, 0, 64'h0000_0000_0000_0000, 64'h8000_0000_0000_0000, 64'h0000_0000_0000_0000,
              64'h8000_0000_0000_0000);
      alu_row(14, CL2_AMO_MAX, 1, 0, 64'hFFFF_FFFF_FFFF_FFFE, 64'hFFFF_FFFF_FFFF_FFFF, 64'hFFFF_FFFF_FFFF_FFFF,
              64'hFFFF_FFFF_FFFF_FFFF);
      alu_row(15, CL2_AMO_MAXU, 1, 0, 64'h0000_0000_0000_0001, 64'h7FFF_FFFF_FFFF_FFFF, 64'h7FFF_FFFF_FFFF_FFFF,
              64'h7FFF_FFFF_FFFF_FFFF);
    endfunction

    // REGISTERS
    task read_errors(output cl2_err_regs regs);
      bit [31:0] value;
      regs = new();
      env.apb.read(REG_INT_STATUS, regs.status);
      env.apb.read(REG_ERR_INFO, regs.info);
      env.apb.read(REG_ERR_ADDR_LO, value);
      regs.addr[31:0] = value;
      env.apb.read(REG_ERR_ADDR_HI, value);
      regs.addr[43:32] = value[11:0];
      env.apb.read(REG_CNT_ECC_CORR, regs.corrected);
      env.apb.read(REG_CNT_ECC_UNCORR, regs.uncorrectable);
      env.apb.read(REG_CNT_BUS_ERR, regs.bus);
      env.apb.read(REG_CNT_PROTO_ERR, regs.protocol);
    endtask

    task clear_errors();
      env.apb.write(REG_INT_STATUS, 32'h1F);
      env.apb.write(REG_ERR_CLEAR, 32'h1);
      env.apb.write(REG_CNT_ECC_CORR, 0);
      env.apb.write(REG_CNT_ECC_UNCORR, 0);
      env.apb.write(REG_CNT_BUS_ERR, 0);
      env.apb.write(REG_CNT_PROTO_ERR, 0);
    endtask

    // Counters and interrupt bits after a known set of events since clear_errors
    task expect_counts(string what, int corrected, int uncorrectable, int fill_bus = 0);
      cl2_err_regs regs;
      bit [4:0] bits = {1'b0, 1'b0, fill_bus > 0, uncorrectable > 0, corrected > 0};
      read_errors(regs);
      if (regs.corrected != corrected || regs.uncorrectable != uncorrectable || regs.bus != fill_bus || regs.protocol != 0)
        fail($sformatf("%s: counters corrected %0d uncorrectable %0d bus %0d protocol %0d, expected %0d %0d %0d 0", what,
                       regs.corrected, regs.uncorrectable, regs.bus, regs.protocol, corrected, uncorrectable, fill_bus));
      if (regs.status[4:0] != bits) fail($sformatf("%s: INT_STATUS %h, expected %h", what, regs.status, bits));
      if (env.sys.irq != (regs.status[4:0] != 0)) fail($sformatf("%s: irq %0d with INT_STATUS %h", what, env.sys.irq, regs.status));
    endtask

    // The first event since clear_errors; syndrome < 0 takes any
    task expect_log(string what, bit [2:0] kind, line_t la, int syndrome = -1);
      cl2_err_regs regs;
      read_errors(regs);
      if (!regs.info[0]) fail({what, ": ERR_INFO not valid"});
      if (regs.info[3:1] != kind) fail($sformatf("%s: ERR_INFO type %0d, expected %0d", what, regs.info[3:1], kind));
      if (syndrome >= 0 && regs.info[15:8] != syndrome[7:0])
        fail($sformatf("%s: ERR_INFO syndrome %h, expected %h", what, regs.info[15:8], syndrome[7:0]));
      if (kind > LOG_ECC_UNCORR && regs.info[15:8] != 0) fail($sformatf("%s: syndrome %h on a bus error", what, regs.info[15:8]));
      if (regs.info[17:16] != 2'(geom.bank_of(la)))
        fail($sformatf("%s: ERR_INFO %h gives bank %0d, line is in bank %0d", what, regs.info, regs.info[17:16],
                       geom.bank_of(la)));
      if (regs.addr != {la, 6'b0}) fail($sformatf("%s: ERR_ADDR %h, expected %h", what, regs.addr, {la, 6'b0}));
    endtask

    task expect_no_log(string what);
      cl2_err_regs regs;
      read_errors(regs);
      if (regs.status != 0 || regs.info[0] || regs.bus != 0 || regs.corrected != 0 || regs.uncorrectable != 0)
        fail($sformatf("%s: INT_STATUS %h ERR_INFO %h counters %0d %0d %0d, no error expected", what, regs.status,
                       regs.info, regs.corrected, regs.uncorrectable, regs.bus));
    endtask

    // LINE PLACEMENT
    // Evicts a line from the L2: one core may allocate only the line's way
    // and misses in its set. Returns the memory writes it caused.
    task automatic evict_from_l2(line_t la, output int writes, input int core = 7);
      int way = ecc.way_of(la);
      int prior = memory_writes();
      line_t other = fresh_line(geom.bank_of(la), geom.set_of(la));
      if (way < 0) fail($sformatf("line %h not found in the tag RAM (way %0d)", la, way));
      env.apb.write(REG_PART_MASK_CORE + 12'(4 * core), 32'(1) << way);
      load(core, other);
      env.wait_idle();
      env.apb.write(REG_PART_MASK_CORE + 12'(4 * core), 0);
      evict(core, other);
      env.wait_idle();
      if (ecc.way_of(la) != -1) fail($sformatf("line %h still in the tag RAM after its eviction", la));
      writes = memory_writes() - prior;
    endtask

    // A line in the L2 that no L1 holds: clean (loaded and evicted) or dirty
    // (stored and written back)
    task automatic uncached_line(line_t la, bit dirty, int core);
      if (dirty) store(core, la, $urandom_range(WORDS - 1));
      else load(core, la);
      env.wait_idle();
      evict(core, la);
      env.wait_idle();
    endtask

    function int find_way(line_t la);
      int way = ecc.way_of(la);
      if (way < 0) fail($sformatf("line %h not found in the tag RAM (way %0d)", la, way));
      return way;
    endfunction

    function word_t random_operand(int kind);
      case (kind % 4)
        0: return {$urandom(), $urandom()};
        1: return 64'($urandom_range(1000));
        2: return -64'($urandom_range(1000));
        default: return {1'b1, 31'($urandom()), $urandom()};
      endcase
    endfunction

    // FAR ATOMICS
    // Every operation and size against the model, on lines absent, clean,
    // dirty and with a chosen starting value
    task test_amo_ops();
      word_t starts[4] = '{64'h0000_0000_7FFF_FFF0, 64'hFFFF_FFFF_8000_0010, 64'h8000_0000_0000_0003, 64'h7FFF_FFFF_FFFF_FFFE};
      int checked = 0;
      set_latency(2, 40);
      bring_up();
      check_alu();
      for (int op = 0; op <= 8; op++) begin
        for (int size = 0; size < 2; size++) begin
          for (int kind = 0; kind < 4; kind++) begin
            int core = (op + 3 * size + kind) % CL2_NCORE;
            int other = (core + 1 + kind) % CL2_NCORE;
            int reader = (core + 5) % CL2_NCORE;
            line_t la = fresh_line((op + kind) % geom.banks, (2 * op + size + kind) % geom.sets);
            int word = $urandom_range(WORDS - 1);
            int offset = word * 8 + (size ? 0 : 4 * $urandom_range(1));
            word_t operand = random_operand(op + kind + size);
            word_t old, new_word;
            cl2_amo_call call;
            string what = $sformatf("op %0d size %0d line kind %0d", op, size, kind);
            int writes;

            // Line state
            if (kind == 1) uncached_line(la, 0, other);
            if (kind == 2) uncached_line(la, 1, other);
            if (kind == 3) begin
              cl2_amo_call setup;
              amo(other, la, CL2_AMO_SWAP, 1, word * 8, starts[(op + size) % 4], setup);
              env.wait_idle();
              expect_call(setup, okay_status(), {what, " starting swap"});
            end

            old = predict(la, 4'(op), 1'(size), offset, operand, new_word);
            amo(core, la, 4'(op), 1'(size), offset, operand, call);
            env.wait_idle();
            expect_call(call, okay_status(), what, old, 1);
            checked++;

            // No L1 holds the line afterwards and it is dirty in the L2
            if (kind == 1) begin
              evict_from_l2(la, writes);
              if (writes != (env.build.has_atomics ? 1 : 0))
                fail($sformatf("%s: %0d memory writes evicting the line after the AMO", what, writes));
            end
            load(reader, la, word);
            env.wait_idle();
            if (last(reader, la).rsp_opcode != CL2_RSP_DATA_UNIQUE)
              fail($sformatf("%s: ReadShared after the AMO answered %s, the line should be in no L1", what,
                             cl2_ref_model::rsp_name(last(reader, la).rsp_opcode)));
            evict(reader, la);
            env.wait_idle();
          end
        end
      end
      $display("AMO ops checked %0d", checked);
      model.amo_report();
      expect_no_log("after the AMOs");
      env.finish();
    endtask

    // Unknown operations and misaligned addresses change nothing
    task test_amo_status();
      int cases = 0;
      set_latency(2, 40);
      bring_up();
      for (int round = 0; round < 24; round++) begin
        int state = round % 3;
        int core = round % CL2_NCORE;
        line_t la = fresh_line(round % geom.banks, round % geom.sets);
        int word = $urandom_range(WORDS - 1);
        int holders[$];
        mesi_t prior[CL2_NCORE];
        longint fills_before;
        bit [3:0] op;
        bit size = round[0];
        int low;
        bit [1:0] status;
        cl2_amo_call call;
        string what;

        // Absent, shared by two other cores, modified in another core
        if (state == 1) begin
          holders = '{(core + 1) % CL2_NCORE, (core + 2) % CL2_NCORE};
          foreach (holders[i]) load(holders[i], la, word);
        end
        if (state == 2) begin
          holders = '{(core + 3) % CL2_NCORE};
          store(holders[0], la, word);
        end
        env.wait_idle();
        foreach (prior[c]) prior[c] = env.agents[c].get_state(la);

        // Unknown operation, or a known one at a misaligned address
        if (round < 12) begin
          op = 4'(9 + round % 7);
          low = size ? 0 : 4 * (round / 2 % 2);
          status = CL2_STATUS_UNSUPP;
        end else begin
          op = 4'($urandom_range(8));
          do low = $urandom_range(7); while (size ? low == 0 : low % 4 == 0);
          status = env.build.has_atomics ? CL2_STATUS_BUS_ERR : CL2_STATUS_UNSUPP;
        end
        what = $sformatf("round %0d op %0d size %0d offset %0d state %0d", round, op, size, word * 8 + low, state);
        fills_before = fills();
        snoops.delete();
        amo(core, la, op, size, word * 8 + low, random_operand(round), call);
        env.wait_idle();
        expect_call(call, status, what);
        if (fills() != fills_before) fail({what, ": fill for an AMO that must not fill"});
        if (snoops_to(la) != 0) fail({what, ": snoop for an AMO that must not snoop"});
        foreach (prior[c])
          if (env.agents[c].get_state(la) != prior[c])
            fail($sformatf("%s: core %0d state %s, was %s", what, c, env.agents[c].get_state(la).name(), prior[c].name()));
        cases++;

        // The holders still read their own data
        foreach (holders[i]) load(holders[i], la, word);
        env.wait_idle();
        evict_all();
      end
      expect_no_log("after unknown and misaligned AMOs");
      $display("AMO status cases %0d", cases);
      model.amo_report();
      env.finish();
    endtask

    // AMOs to lines held E, M and S, by other cores and by the requester
    task test_amo_owner();
      int cases = 0;
      set_latency(2, 40);
      bring_up();
      for (int round = 0; round < 36; round++) begin
        int setup = round % 6;
        int requester = round % CL2_NCORE;
        int first = (requester + 1) % CL2_NCORE;
        int second = (requester + 2) % CL2_NCORE;
        int reader = (requester + 4) % CL2_NCORE;
        line_t la = fresh_line(round % geom.banks, round % geom.sets);
        int word = $urandom_range(WORDS - 1);
        bit size = $urandom_range(1);
        int offset = word * 8 + (size ? 0 : 4 * $urandom_range(1));
        bit [3:0] op = 4'(round % 9);
        word_t operand = random_operand(round);
        word_t old, new_word;
        int holders[$];
        mesi_t prior[CL2_NCORE];
        cl2_amo_call call;
        string what;

        case (setup)
          0: load(first, la, word);
          1: store(first, la, word);
          2: load(requester, la, word);
          3: store(requester, la, word);
          4: begin
            load(first, la, word);
            env.wait_idle();
            load(second, la, word);
            env.wait_idle();
            load(requester, la, word);
          end
          default: begin
            load(first, la, word);
            env.wait_idle();
            load(second, la, word);
          end
        endcase
        env.wait_idle();
        foreach (prior[c]) begin
          prior[c] = env.agents[c].get_state(la);
          if (prior[c] != MESI_I) holders.push_back(c);
        end
        what = $sformatf("round %0d holders %p (%s) op %0d size %0d", round, holders, prior[holders[0]].name(), op, size);
        if (setup < 4 && prior[holders[0]] != ((setup % 2) ? MESI_M : MESI_E))
          fail($sformatf("%s: setup left %s", what, prior[holders[0]].name()));

        // The owner's dirty data is what the AMO works on
        old = predict(la, op, size, offset, operand, new_word);
        if (prior[holders[0]] == MESI_M)
          new_word = cl2_ref_model::amo_apply(op, size, offset[2], operand, env.agents[holders[0]].contents[la][word*64+:64],
                                              old);
        snoops.delete();
        amo(requester, la, op, size, offset, operand, call);
        env.wait_idle();
        expect_call(call, okay_status(), what, old, 1);
        if (env.build.has_atomics) begin
          foreach (holders[i]) begin
            if (env.agents[holders[i]].get_state(la) != MESI_I) fail($sformatf("%s: core %0d kept the line", what, holders[i]));
            if (snoops_to(la, holders[i], CL2_SNP_INVALIDATE) != 1)
              fail($sformatf("%s: core %0d got %0d SnpInvalidate", what, holders[i], snoops_to(la, holders[i], CL2_SNP_INVALIDATE)));
          end
          if (snoops_to(la) != holders.size()) fail($sformatf("%s: %0d snoops for %0d holders", what, snoops_to(la), holders.size()));
          load(reader, la, word);
          env.wait_idle();
          if (last(reader, la).rsp_opcode != CL2_RSP_DATA_UNIQUE) fail({what, ": line still recorded in an L1 after the AMO"});
        end else begin
          if (snoops_to(la) != 0) fail({what, ": snoop for an unsupported AMO"});
          foreach (prior[c]) if (env.agents[c].get_state(la) != prior[c]) fail($sformatf("%s: core %0d state changed", what, c));
        end
        cases++;
        evict_all();
      end
      $display("AMO owner cases %0d", cases);
      model.amo_report();
      expect_no_log("after the owner cases");
      env.finish();
    endtask

    // An AMO racing a ReadUnique, a CleanUnique upgrade, a WriteBack and
    // another AMO of the same line, with the second request sent from 4
    // cycles before to 11 cycles after the AMO
    task test_amo_race();
      int cases = 0;
      set_latency(4, 30);
      bring_up();
      for (int mode = 0; mode < 4; mode++) begin
        for (int delay = 0; delay < 16; delay++) begin
          int a = (mode + delay) % CL2_NCORE;
          int b = (a + 1) % CL2_NCORE;
          int c = (a + 2) % CL2_NCORE;
          line_t la = fresh_line(delay % geom.banks, delay % geom.sets);
          int word = $urandom_range(WORDS - 1);
          bit size = $urandom_range(1);
          int offset = word * 8 + (size ? 0 : 4 * $urandom_range(1));
          int shift = delay - 4;
          cl2_amo_call call, other_call;
          string what = $sformatf("mode %0d shift %0d", mode, shift);

          case (mode)
            0: uncached_line(la, 1, c);
            1: begin
              load(b, la, word);
              env.wait_idle();
              load(c, la, word);
            end
            2: store(b, la, word);
            default: uncached_line(la, 0, c);
          endcase
          env.wait_idle();
          if (shift < 0) begin
            race_second(mode, b, la, word, size, other_call);
            env.wait_cycles(-shift);
          end
          amo(a, la, 4'($urandom_range(8)), size, offset, random_operand(delay), call);
          if (shift >= 0) begin
            env.wait_cycles(shift);
            race_second(mode, b, la, word, size, other_call);
          end
          env.wait_idle();
          expect_call(call, okay_status(), what);
          if (mode == 3) expect_call(other_call, okay_status(), {what, " second AMO"});
          load(c, la, word);
          env.wait_idle();
          evict_all();
          cases++;
        end
      end
      $display("AMO races %0d, CleanUnique answered with DataUnique %0d, snoops crossing a release %0d", cases,
               model.stat_upgrade_lost, model.stat_snoop_crossing);
      model.amo_report();
      expect_no_log("after the races");
      env.finish();
    endtask

    task automatic race_second(int mode, int core, line_t la, int word, bit size, output cl2_amo_call call);
      case (mode)
        0, 1: store(core, la, word);
        2: evict(core, la);
        default: amo(core, la, 4'($urandom_range(8)), size, word * 8, random_operand(word), call);
      endcase
    endtask

    // Requests to one line take effect in the order they reach the bank.
    // Requests sent one cycle apart to an idle bank reach it in that order.
    task test_amo_serial();
      set_latency(4, 30);
      bring_up();
      model.amo_in_order = 1;
      for (int round = 0; round < 16; round++) begin
        int setup = round % 4;
        line_t la = fresh_line(round % geom.banks, round % geom.sets);
        int word = $urandom_range(WORDS - 1);
        bit all_add = (round % 2 == 0);
        word_t start;
        cl2_amo_call sent[$];
        word_t operands[$];

        // Uncached dirty, absent, modified in core 7, shared by cores 6 and 7
        case (setup)
          0: uncached_line(la, 1, 7);
          1: ;
          2: store(7, la, word);
          default: begin
            load(6, la, word);
            env.wait_idle();
            load(7, la, word);
          end
        endcase
        env.wait_idle();
        start = model.latest(la)[word*64+:64];

        // Seven requests one cycle apart, a ReadShared among them unless all add
        for (int k = 0; k < 7; k++) begin
          int core = (round + k) % 6;
          cl2_amo_call call;
          word_t operand = all_add ? 64'(1000 * (k + 1) + round) : random_operand(k + round);
          if (!all_add && k == 3) load(core, la, word);
          else begin
            amo(core, la, all_add ? CL2_AMO_ADD : 4'($urandom_range(8)), 1, word * 8, operand, call);
            sent.push_back(call);
            operands.push_back(operand);
          end
          env.wait_cycles(1);
        end
        env.wait_idle();
        foreach (sent[i]) expect_call(sent[i], okay_status(), $sformatf("round %0d AMO %0d", round, i));

        // With every AMO an add, the old values are the running sums in REQ order
        if (all_add && env.build.has_atomics) begin
          word_t sum = start;
          int order[$];
          foreach (sent[i]) begin
            int place = 0;
            while (place < order.size() && cl2_ref_model::issued_before(sent[order[place]].entry.req, sent[i].entry.req))
              place++;
            order.insert(place, i);
          end
          foreach (order[i]) begin
            cl2_amo_call call = sent[order[i]];
            if (call.old != sum)
              fail($sformatf("round %0d: AMO of core %0d sent at %0d returned %h, running sum %h", round, call.core,
                             call.entry.req_cycle, call.old, sum));
            sum += operands[order[i]];
          end
          if (model.latest(la)[word*64+:64] != sum) fail($sformatf("round %0d: model word %h after the adds, sum %h", round,
                                                                   model.latest(la)[word*64+:64], sum));
        end
        load(7, la, word);
        env.wait_idle();
        evict_all();
      end
      model.amo_in_order = 0;
      model.amo_report();
      expect_no_log("after the serial rounds");
      env.finish();
    endtask

    // A fill error under an AMO: BUS_ERR, nothing installed or written, one
    // fill bus error logged. A ReadShared waiting behind the AMO replays.
    task test_amo_fill_error();
      bit seen_slverr, seen_decerr;
      int rounds = 0;
      set_latency(10, 40);
      bring_up();
      while (rounds < 8 || (env.build.has_atomics && !(seen_slverr && seen_decerr) && rounds < 24)) begin
        int core = rounds % CL2_NCORE;
        int waiter = (core + 3) % CL2_NCORE;
        line_t la = fresh_line(rounds % geom.banks, rounds % geom.sets);
        int port = geom.port_of(la);
        int word = $urandom_range(WORDS - 1);
        longint fills_before = fills();
        cl2_amo_call call;
        string what = $sformatf("round %0d line %h", rounds, la);
        clear_errors();
        env.mems[port].fill_error_pct = 100;
        amo(core, la, 4'($urandom_range(8)), 1, word * 8, random_operand(rounds), call);
        env.wait_cycles(2);
        if (rounds % 2 == 1) load(waiter, la, word);
        while (env.build.has_atomics && fills() == fills_before) env.wait_cycles(1);
        env.mems[port].fill_error_pct = 0;
        env.wait_idle();
        if (env.build.has_atomics) begin
          cl2_axi_read fill = null;
          foreach (env.mems[port].completed[i]) if (env.mems[port].completed[i].line == la) fill = env.mems[port].completed[i];
          if (fill == null) fail({what, ": no fill"});
          foreach (fill.resp[b]) begin
            if (fill.resp[b] == 2'b10) seen_slverr = 1;
            if (fill.resp[b] == 2'b11) seen_decerr = 1;
          end
          expect_call(call, CL2_STATUS_BUS_ERR, what);
          expect_log(what, LOG_FILL_BUS, la);
          expect_counts(what, 0, 0, 1);
          if (rounds % 2 == 1 && last(waiter, la).rsp_status != CL2_STATUS_OKAY)
            fail({what, ": ReadShared behind the AMO did not replay to a good fill"});
        end else begin
          expect_call(call, CL2_STATUS_UNSUPP, what);
          if (fills() != fills_before + (rounds % 2)) fail({what, ": fill for an unsupported AMO"});
          expect_no_log(what);
        end

        // Nothing was installed or written, so memory still holds the line
        evict_all();
        load(core, la, word);
        env.wait_idle();
        if (last(core, la).rsp_opcode != CL2_RSP_DATA_UNIQUE || last(core, la).rsp_status != CL2_STATUS_OKAY)
          fail({what, ": line read after the failed AMO"});
        evict_all();
        rounds++;
      end
      if (env.build.has_atomics && !(seen_slverr && seen_decerr))
        fail($sformatf("fills failed with SLVERR %0d DECERR %0d only", seen_slverr, seen_decerr));
      $display("AMO fill error rounds %0d", rounds);
      model.amo_report();
      env.finish();
    endtask

    // Random traffic with AMOs, misaligned and unknown ones among them
    task test_amo_random();
      line_t pool[$];
      int ops = arg("ops", 600);
      int amo_pct = arg("amo_pct", 12);
      bit backpressure = arg("bp", 0);
      bit errors = arg("errors", 0);
      int fill_errors, write_errors;
      cl2_err_regs regs;
      int amos;

      set_latency(arg("min_latency", 2), arg("max_latency", 86));
      env.knobs.evict_permille = arg("evict", 4);
      env.knobs.capacity = arg("capacity", 6);
      env.knobs.credit_delay = 2;
      env.knobs.ack_delay = 3;
      env.knobs.snoop_delay = 2;
      env.knobs.drop_on_shared_pct = 20;
      if (backpressure) begin
        env.knobs.snp_credits = 1;
        env.knobs.rsp_credits = 1;
        env.knobs.credit_delay = 6;
        env.knobs.ack_delay = 10;
        env.knobs.snoop_delay = 5;
        env.knobs.req_pct = 60;
        env.knobs.srsp_pct = 50;
        foreach (env.mems[p]) begin
          env.mems[p].ar_ready_pct = 40;
          env.mems[p].aw_ready_pct = 40;
          env.mems[p].w_ready_pct = 50;
          env.mems[p].r_gap_pct = 30;
        end
      end
      foreach (env.agents[c]) env.agents[c].drop_all();
      bring_up();
      random_fields = 1;
      if (errors) begin
        foreach (env.mems[p]) begin
          env.mems[p].fill_error_pct = arg("fill_err", 6);
          env.mems[p].write_error_pct = arg("write_err", 6);
        end
      end
      env.make_pool(pool, arg("pool", 48), arg("sets_used", geom.sets < 4 ? geom.sets : 4), geom.banks);
      env.random_traffic(pool, ops, 30, 8, amo_pct);
      env.wait_idle();
      foreach (env.mems[p]) begin
        env.mems[p].fill_error_pct = 0;
        env.mems[p].write_error_pct = 0;
      end
      random_fields = 0;

      // Error log against the injected bus errors; misaligned AMOs log nothing
      fill_errors = env.mems[0].fill_errors_injected + env.mems[1].fill_errors_injected;
      write_errors = env.mems[0].write_errors_injected + env.mems[1].write_errors_injected;
      read_errors(regs);
      $display("bus errors injected: fill %0d write %0d; INT_STATUS %h ERR_INFO %h CNT_BUS_ERR %0d", fill_errors,
               write_errors, regs.status, regs.info, regs.bus);
      if (regs.status[4:0] != {1'b0, write_errors > 0, fill_errors > 0, 2'b00})
        fail($sformatf("INT_STATUS %h with %0d fill and %0d write errors", regs.status, fill_errors, write_errors));
      if (regs.bus != fill_errors + write_errors)
        fail($sformatf("CNT_BUS_ERR %0d, %0d bus error events", regs.bus, fill_errors + write_errors));
      if (fill_errors + write_errors > 0 && !(regs.info[0] && regs.info[3:1] inside {LOG_FILL_BUS, LOG_WB_BUS}))
        fail($sformatf("ERR_INFO %h after bus errors", regs.info));

      amos = model.stat_amo_okay + model.stat_amo_bus_err + model.stat_amo_unsupp + model.stat_amo_misaligned +
          model.stat_amo_unclear;
      model.amo_report();
      if (amos < ops * CL2_NCORE * amo_pct / 400) fail($sformatf("only %0d AMOs answered", amos));
      if (env.build.has_atomics && model.stat_amo_okay < amos / 2) fail("fewer than half the AMOs succeeded");
      if (env.build.has_atomics && (model.stat_amo_misaligned == 0 || model.stat_amo_unsupp == 0))
        fail("no misaligned or no unknown AMO in the mix");
      if (env.build.has_atomics && model.stat_amo_holders == 0) fail("no AMO found its line in an L1");
      env.finish();
    endtask

    // ECC
    function void need_ecc();
      if (!env.build.has_ecc) fail("the build stores no check bits");
    endfunction

    function int random_position(int kind);
      return (kind % 2 == 0) ? $urandom_range(63) : 64 + $urandom_range(7);
    endfunction

    // Single-bit errors corrected on hits, kept until the line is written,
    // and not reported for an early read of a predicted way that misses
    task test_ecc_hit();
      set_latency(4, 30);
      bring_up();
      need_ecc();
      for (int round = 0; round < 12; round++) begin
        int core = round % CL2_NCORE;
        int reader = (core + 3) % CL2_NCORE;
        line_t la = fresh_line(round % geom.banks, (5 * round) % geom.sets);
        int word = $urandom_range(WORDS - 1);
        int position = random_position(round);
        int way;
        bit [7:0] syndrome = cl2_ecc_injector::syndrome_of('{position});
        string what = $sformatf("round %0d line %h word %0d position %0d", round, la, word, position);

        uncached_line(la, round % 3 == 2, core);
        way = find_way(la);
        clear_errors();
        ecc.flip(la, way, word, position);
        if (ecc.stored_syndrome(la, way, word) != syndrome)
          fail($sformatf("%s: stored syndrome %h after the flip, expected %h", what, ecc.stored_syndrome(la, way, word), syndrome));

        // Corrected, logged and counted once per read
        load(reader, la, word);
        env.wait_idle();
        if (last(reader, la).rsp_status != CL2_STATUS_OKAY) fail({what, ": read not OKAY"});
        expect_log(what, LOG_ECC_CORR, la, syndrome);
        expect_counts(what, 1, 0);
        evict(reader, la);
        env.wait_idle();
        load((reader + 1) % CL2_NCORE, la, (word + 1) % WORDS);
        env.wait_idle();
        expect_log({what, " second read"}, LOG_ECC_CORR, la, syndrome);
        expect_counts({what, " second read"}, 2, 0);

        // A WriteBack writes the line with fresh check bits
        store((reader + 1) % CL2_NCORE, la, word);
        env.wait_idle();
        evict((reader + 1) % CL2_NCORE, la);
        env.wait_idle();
        for (int w = 0; w < WORDS; w++)
          if (ecc.stored_syndrome(la, find_way(la), w) != 0) fail($sformatf("%s: word %0d not rewritten", what, w));
        clear_errors();
        load(reader, la, word);
        env.wait_idle();
        expect_no_log({what, " after the rewrite"});
        evict(reader, la);
        env.wait_idle();
      end

      // Early read of a predicted way that holds an error and misses
      for (int round = 0; round < 8; round++) begin
        int bank = round % geom.banks;
        int set = (3 * round + 1) % geom.sets;
        line_t hit_line = fresh_line(bank, set);
        line_t other = fresh_line(bank, set);
        int word = $urandom_range(WORDS - 1);
        string what = $sformatf("predicted way round %0d", round);
        uncached_line(other, 0, 1);
        uncached_line(hit_line, 0, 2);
        uncached_line(other, 0, 3);
        clear_errors();
        ecc.flip(other, find_way(other), word, random_position(round));
        load(4, hit_line, word);
        env.wait_idle();
        expect_no_log(what);
        evict(4, hit_line);
        load(5, other, word);
        env.wait_idle();
        expect_counts({what, " reading the line with the error"}, 1, 0);
        evict_all();
      end
      env.finish();
    endtask

    // Double-bit errors on hits: ECC_ERR, logged, line left as it was
    task test_ecc_double();
      set_latency(4, 30);
      bring_up();
      need_ecc();
      for (int round = 0; round < 12; round++) begin
        int core = round % CL2_NCORE;
        int reader = (core + 3) % CL2_NCORE;
        int writer = (core + 5) % CL2_NCORE;
        line_t la = fresh_line(round % geom.banks, (7 * round) % geom.sets);
        int word = $urandom_range(WORDS - 1);
        int positions[$];
        int way, writes;
        bit dirty = round % 2;
        bit [ECC_ROW_W-1:0] row;
        bit [7:0] syndrome;
        string what;

        // Two data bits, a data and a check bit, or two check bits
        case (round % 3)
          0: begin
            positions.push_back($urandom_range(62));
            positions.push_back($urandom_range(63, positions[0] + 1));
          end
          1: begin
            positions.push_back($urandom_range(63));
            positions.push_back(64 + $urandom_range(7));
          end
          default: begin
            positions.push_back(64 + $urandom_range(6));
            positions.push_back($urandom_range(71, positions[0] + 1));
          end
        endcase
        syndrome = cl2_ecc_injector::syndrome_of(positions);
        what = $sformatf("round %0d line %h word %0d positions %p", round, la, word, positions);

        uncached_line(la, dirty, core);
        way = find_way(la);
        foreach (positions[i]) ecc.flip(la, way, word, positions[i]);
        row = ecc.snapshot(la, way);
        model.ecc_bad[la] = 1;
        clear_errors();

        // ReadShared and ReadUnique both get ECC_ERR and install nothing
        load(reader, la, word);
        env.wait_idle();
        if (last(reader, la).rsp_status != CL2_STATUS_ECC_ERR) fail($sformatf("%s: ReadShared status %0d", what,
                                                                             last(reader, la).rsp_status));
        if (env.agents[reader].get_state(la) != MESI_I) fail({what, ": line installed after ECC_ERR"});
        expect_log(what, LOG_ECC_UNCORR, la, syndrome);
        expect_counts(what, 0, 1);
        store(writer, la, word);
        env.wait_idle();
        if (last(writer, la).rsp_status != CL2_STATUS_ECC_ERR) fail({what, ": ReadUnique not ECC_ERR"});
        expect_counts({what, " ReadUnique"}, 0, 2);
        if (ecc.way_of(la) != way || ecc.snapshot(la, way) != row) fail({what, ": line changed by the reads"});

        // A clean line is dropped on eviction, a dirty one leaves as read
        if (dirty) model.line(la).latest = ecc.stored_data(la, way);
        evict_from_l2(la, writes);
        if (writes != dirty) fail($sformatf("%s: %0d memory writes on eviction", what, writes));
        model.ecc_bad.delete(la);
        load(reader, la, word);
        env.wait_idle();
        if (last(reader, la).rsp_status != CL2_STATUS_OKAY) fail({what, ": read after the eviction"});
        evict_all();
      end
      env.finish();
    endtask

    // Errors on dirty victims: a double-bit line reaches memory as read and
    // is logged, a single-bit line is corrected on its way out
    task test_ecc_victim();
      set_latency(4, 30);
      bring_up();
      need_ecc();
      for (int round = 0; round < 12; round++) begin
        int core = round % CL2_NCORE;
        line_t la = fresh_line(round % geom.banks, (3 * round) % geom.sets);
        int word = $urandom_range(WORDS - 1);
        bit double_error = (round % 3 != 2);
        int positions[$];
        int way, writes;
        line_data_t as_read;
        bit [7:0] syndrome;
        string what;

        if (double_error) positions = '{$urandom_range(31), 32 + $urandom_range(31)};
        else positions = '{$urandom_range(63)};
        if (round % 3 == 1) positions[1] = 64 + $urandom_range(7);
        syndrome = cl2_ecc_injector::syndrome_of(positions);
        what = $sformatf("round %0d line %h word %0d positions %p", round, la, word, positions);

        uncached_line(la, 1, core);
        way = find_way(la);
        foreach (positions[i]) ecc.flip(la, way, word, positions[i]);
        as_read = ecc.stored_data(la, way);
        if (double_error) begin
          model.line(la).latest = as_read;
          model.ecc_bad[la] = 1;
        end
        clear_errors();
        evict_from_l2(la, writes);
        if (writes != 1) fail($sformatf("%s: %0d memory writes for the dirty victim", what, writes));
        if (double_error && model.memory[la] != as_read) fail({what, ": memory does not hold the line as read"});
        expect_log(what, double_error ? LOG_ECC_UNCORR : LOG_ECC_CORR, la, syndrome);
        expect_counts(what, !double_error, double_error);
        model.ecc_bad.delete(la);

        // The line comes back from memory with what was written
        load(core, la, word);
        env.wait_idle();
        if (last(core, la).rsp_status != CL2_STATUS_OKAY) fail({what, ": read after the eviction"});
        evict_all();
      end
      env.finish();
    endtask

    // Errors under AMOs: a double-bit error answers ECC_ERR and writes
    // nothing, a single-bit error is corrected and the line rewritten
    task test_ecc_amo();
      set_latency(4, 30);
      bring_up();
      need_ecc();
      for (int round = 0; round < 18; round++) begin
        int core = round % CL2_NCORE;
        int first = (core + 1) % CL2_NCORE;
        int second = (core + 2) % CL2_NCORE;
        line_t la = fresh_line(round % geom.banks, (5 * round + 2) % geom.sets);
        int word = $urandom_range(WORDS - 1);
        int error_word = (round % 2) ? word : $urandom_range(WORDS - 1);
        bit double_error = (round % 3 != 2);
        bit shared = (round % 4 == 1);
        bit dirty = (round % 4 == 2);
        int positions[$];
        int way, writes;
        bit [ECC_ROW_W-1:0] row;
        bit [7:0] syndrome;
        word_t operand = random_operand(round);
        word_t old, new_word;
        cl2_amo_call call;
        string what;

        if (double_error) positions = '{$urandom_range(40), 41 + $urandom_range(30)};
        else positions = '{random_position(round)};
        syndrome = cl2_ecc_injector::syndrome_of(positions);
        what = $sformatf("round %0d line %h AMO word %0d error word %0d positions %p", round, la, word, error_word, positions);

        uncached_line(la, dirty, core);

        // The first reader holds the line E and may answer the second
        // reader's snoop with its data, which leaves the line dirty
        if (shared) begin
          int snoop_data = model.stat_snoop_data;
          load(first, la, word);
          env.wait_idle();
          load(second, la, word);
          env.wait_idle();
          if (model.stat_snoop_data != snoop_data) dirty = 1;
        end
        way = find_way(la);
        foreach (positions[i]) ecc.flip(la, way, error_word, positions[i]);
        row = ecc.snapshot(la, way);
        if (double_error) model.ecc_bad[la] = 1;
        clear_errors();
        old = predict(la, CL2_AMO_ADD, 1, word * 8, operand, new_word);
        amo(core, la, CL2_AMO_ADD, 1, word * 8, operand, call);
        env.wait_idle();
        if (shared && (env.agents[first].get_state(la) != MESI_I || env.agents[second].get_state(la) != MESI_I))
          fail({what, ": sharers not invalidated"});

        if (double_error) begin
          expect_call(call, CL2_STATUS_ECC_ERR, what);
          expect_log(what, LOG_ECC_UNCORR, la, syndrome);
          expect_counts(what, 0, 1);
          if (ecc.way_of(la) != way || ecc.snapshot(la, way) != row) fail({what, ": line written by an AMO with ECC_ERR"});
          amo(core, la, CL2_AMO_SWAP, 0, word * 8, operand, call);
          env.wait_idle();
          expect_call(call, CL2_STATUS_ECC_ERR, {what, " second AMO"});
          expect_counts({what, " second AMO"}, 0, 2);

          // Eviction: as read when dirty (the AMO did not write it), dropped when clean
          if (dirty) model.line(la).latest = ecc.stored_data(la, way);
          evict_from_l2(la, writes);
          if (writes != dirty) fail($sformatf("%s: %0d memory writes on eviction", what, writes));
          model.ecc_bad.delete(la);
        end else begin
          expect_call(call, CL2_STATUS_OKAY, what, old, 1);
          expect_log(what, LOG_ECC_CORR, la, syndrome);
          expect_counts(what, 1, 0);
          if (ecc.way_of(la) != way) fail({what, ": line moved"});
          for (int w = 0; w < WORDS; w++)
            if (ecc.stored_syndrome(la, way, w) != 0) fail($sformatf("%s: word %0d not rewritten with fresh check bits", what, w));
          if (ecc.stored_data(la, way)[word*64+:64] != new_word) fail({what, ": stored word is not the AMO result"});
          clear_errors();
          load(first, la, error_word);
          env.wait_idle();
          expect_no_log({what, " read after the AMO"});
        end
        load(second, la, word);
        env.wait_idle();
        if (last(second, la).rsp_status != CL2_STATUS_OKAY) fail({what, ": read at the end"});
        evict_all();
      end
      model.amo_report();
      env.finish();
    endtask

    // Random traffic with single-bit errors flipped into quiet lines. Every
    // read must still be correct, and the lines that still hold an error at
    // the end are each logged once when read back.
    task test_ecc_random();
      line_t pool[$];
      int ops = arg("ops", 800);
      int per_set = arg("per_set", 10);
      int sets_used = geom.sets < 4 ? geom.sets : 4;
      int injected = 0;
      bit done = 0;
      line_t flipped[$];
      bit [7:0] flipped_syndrome[$];
      int residual = 0;
      cl2_err_regs regs;

      set_latency(2, 60);
      env.knobs.evict_permille = 4;
      env.knobs.credit_delay = 2;
      env.knobs.ack_delay = 3;
      env.knobs.snoop_delay = 2;
      env.knobs.drop_on_shared_pct = 20;
      bring_up();
      need_ecc();

      // Every line of the pool fits its set, so the L2 evicts nothing
      for (int b = 0; b < geom.banks; b++)
        for (int s = 0; s < sets_used; s++) for (int k = 0; k < per_set; k++) pool.push_back(fresh_line(b, s));
      clear_errors();

      fork
        begin
          env.random_traffic(pool, ops, 35, 8);
          env.wait_idle();
          done = 1;
        end
        while (!done) begin
          line_t la = pool[$urandom_range(pool.size() - 1)];
          int way;
          env.wait_cycles(40 + $urandom_range(200));
          if (done || !quiet(la)) continue;
          way = ecc.way_of(la);
          if (way < 0) continue;
          begin
            int word = $urandom_range(WORDS - 1);
            int position = random_position($urandom_range(1));
            // One error per word at most, so nothing becomes uncorrectable
            if (ecc.stored_syndrome(la, way, word) != 0) continue;
            ecc.flip(la, way, word, position);
            flipped.push_back(la);
            flipped_syndrome.push_back(cl2_ecc_injector::syndrome_of('{position}));
            injected++;
          end
        end
      join

      // Errors logged under traffic are corrected ones on injected lines
      read_errors(regs);
      $display("single-bit errors injected %0d, corrected events %0d, INT_STATUS %h ERR_INFO %h", injected,
               regs.corrected, regs.status, regs.info);
      if (injected < 5) fail($sformatf("only %0d errors injected", injected));
      if (regs.uncorrectable != 0 || regs.status[1] || regs.bus != 0 || regs.protocol != 0)
        fail($sformatf("INT_STATUS %h, uncorrectable %0d, bus %0d, protocol %0d", regs.status, regs.uncorrectable,
                       regs.bus, regs.protocol));
      if (regs.corrected > 0) begin
        bit found = 0;
        foreach (flipped[i])
          if ({flipped[i], 6'b0} == regs.addr && flipped_syndrome[i] == regs.info[15:8]) found = 1;
        if (!regs.info[0] || regs.info[3:1] != LOG_ECC_CORR || !found)
          fail($sformatf("ERR_INFO %h ERR_ADDR %h is no injected error", regs.info, regs.addr));
      end

      // L1s give up their lines, which rewrites the dirty ones. The lines
      // still holding an error are then read once each. Spontaneous
      // evictions are stopped first, because a line evicted between two of
      // its loads is read from the L2 twice.
      env.knobs.evict_permille = 0;
      foreach (env.agents[c]) foreach (env.agents[c].state[la]) evict(c, la);
      env.wait_idle();
      foreach (pool[i]) begin
        int way = ecc.way_of(pool[i]);
        bit bad = 0;
        if (way < 0) continue;
        for (int w = 0; w < WORDS; w++) if (ecc.stored_syndrome(pool[i], way, w) != 0) bad = 1;
        residual += bad;
      end
      clear_errors();
      env.flush_and_read_back();
      read_errors(regs);
      $display("lines still holding an error before the read-back %0d, corrected events in the read-back %0d", residual,
               regs.corrected);
      if (regs.corrected != residual || regs.uncorrectable != 0)
        fail($sformatf("read-back logged %0d corrected and %0d uncorrectable errors, %0d lines hold an error",
                       regs.corrected, regs.uncorrectable, residual));
      model.amo_report();
      env.finish(0);
    endtask

    `include "dv/top/cl2_amo_ecc_tests.svh"

    // I/O PORT
    // Random bursts of every type against the DECERR responder, which a
    // build without the I/O-coherent port keeps
    task test_io_bursts();
      line_t pool[$];
      int count = arg("bursts", 300);
      int ids = arg("ids", 4);
      int sent = 0;
      set_latency(2, 40);
      io.expect_decerr = 1;
      io.valid_gap_pct = 30;
      io.r_ready_pct = 70;
      io.b_ready_pct = 70;
      bring_up();
      env.make_pool(pool, 32, geom.sets < 4 ? geom.sets : 4, geom.banks);
      fork
        env.random_traffic(pool, 150);
        while (sent < count) begin
          bit write = $urandom_range(1);
          io.push(io_gen.make(write, pool[$urandom_range(pool.size() - 1)], 6'($urandom_range(ids - 1) + (write ? 32 : 0))));
          sent++;
          env.wait_cycles($urandom_range(6));
        end
      join
      env.wait_idle();
      io.report();
      if (io.reads_done + io.writes_done != count) fail("I/O bursts missing");
      env.finish();
    endtask

    // I/O PORT, COHERENT
    function void io_setup();
      io.coherent = env.build.has_io;
      io.expect_decerr = !env.build.has_io;
    endfunction

    // Sends a burst and waits for its answer
    task automatic io_run(cl2_io_xfer xfer);
      io.push(xfer);
      while (xfer.finished < 0) env.wait_cycles(1);
    endtask

    function cl2_io_xfer io_burst(bit write, bit [43:0] addr, int beats, int size = 5, bit [1:0] burst = AXI_INCR,
                                  bit [5:0] id = 0);
      cl2_io_xfer xfer = new();
      xfer.write = write;
      xfer.id = id;
      xfer.addr = addr;
      xfer.len = 8'(beats - 1);
      xfer.size = 3'(size);
      xfer.burst = burst;
      if (write) io_gen.fill_write(xfer);
      return xfer;
    endfunction

    // Line bytes an I/O read returned, with the mask of those it covered
    function void io_bytes(cl2_io_xfer xfer, line_t la, output line_data_t data, output bit [63:0] covered);
      data = 0;
      covered = 0;
      for (int n = 0; n < xfer.count(); n++) begin
        bit [43:0] at = xfer.beat_addr(n);
        bit [31:0] lanes = xfer.lanes(n);
        if (line_t'(at >> 6) != la) continue;
        for (int lane = 0; lane < 32; lane++)
          if (lanes[lane]) begin
            data[(int'(at[5]) * 32 + lane)*8+:8] = xfer.data[n][lane*8+:8];
            covered[int'(at[5]) * 32 + lane] = 1;
          end
      end
    endfunction

    function bit io_matches(line_data_t expected, line_data_t data, bit [63:0] covered);
      for (int b = 0; b < 64; b++) if (covered[b] && expected[8*b+:8] != data[8*b+:8]) return 0;
      return 1;
    endfunction

    // Random bursts of every kind, refused ones and exclusive ones among
    // them, from several IDs, mixed with core traffic on the same lines. With
    // +errors=1 memory answers some fills and writes with SLVERR or DECERR.
    task test_io_random();
      line_t pool[$];
      int count = arg("bursts", 400);
      int ids = arg("ids", 4);
      int sent = 0;
      bit backpressure = arg("bp", 0);
      bit errors = arg("errors", 0);
      set_latency(2, 60);
      env.knobs.evict_permille = 4;
      env.knobs.credit_delay = 2;
      env.knobs.ack_delay = 3;
      env.knobs.snoop_delay = 2;
      env.knobs.drop_on_shared_pct = 20;
      io_setup();
      io.valid_gap_pct = backpressure ? 50 : 20;
      io.r_ready_pct = backpressure ? 40 : 80;
      io.b_ready_pct = backpressure ? 40 : 80;
      io.w_early_pct = 20;
      io_gen.illegal_pct = 4;
      io_gen.max_beats = arg("max_beats", 8);
      if (backpressure) begin
        env.knobs.snp_credits = 1;
        env.knobs.rsp_credits = 1;
        env.knobs.credit_delay = 6;
        foreach (env.mems[p]) begin
          env.mems[p].ar_ready_pct = 50;
          env.mems[p].w_ready_pct = 50;
          env.mems[p].r_gap_pct = 30;
        end
      end
      if (errors)
        foreach (env.mems[p]) begin
          env.mems[p].fill_error_pct = arg("fill_err", 8);
          env.mems[p].write_error_pct = arg("write_err", 8);
        end
      bring_up();
      env.make_pool(pool, arg("pool", 48), geom.sets < 4 ? geom.sets : 4, geom.banks);
      fork
        env.random_traffic(pool, arg("ops", 300));
        while (sent < count) begin
          bit write = $urandom_range(1);
          cl2_io_xfer xfer = io_gen.make(write, pool[$urandom_range(pool.size() - 1)],
                                         6'($urandom_range(ids - 1) + (write ? 32 : 0)));
          xfer.lock = ($urandom_range(99) < 5);
          xfer.wlast_random = write && env.build.has_io && $urandom_range(99) < 5;
          if (xfer.lock) xfer.expected_resp = xfer.legal() ? AXI_OKAY : AXI_SLVERR;
          io.push(xfer);
          sent++;
          env.wait_cycles($urandom_range(8));
        end
      join
      env.wait_idle();
      io.report();
      model.io_report();
      if (io.reads_done + io.writes_done != count) fail("I/O bursts missing");
      if (env.build.has_io && (model.stat_io_words_written == 0 || model.stat_io_read_words == 0))
        fail("no I/O data checked");
      if (errors && io.error_answers == 0) fail("no I/O burst met a memory error");
      env.finish();
    endtask

    // A case named in the comma-separated +cases list, every case without it
    function bit io_case_on(string name);
      string list;
      int from = 0;
      if (!$value$plusargs("cases=%s", list)) return 1;
      for (int i = 0; i <= list.len(); i++)
        if (i == list.len() || list[i] == ",") begin
          if (list.substr(from, i - 1) == name) return 1;
          from = i + 1;
        end
      return 0;
    endfunction

    // Directed cases of the coherent port
    task test_io_cases();
      set_latency(4, 30);
      env.knobs.drop_on_shared_pct = 0;
      io_setup();
      bring_up();
      if (!env.build.has_io) fail("the build has no I/O-coherent port");
      if (io_case_on("partial_dirty")) io_case_partial_dirty();
      if (io_case_on("full_shared")) io_case_full_shared();
      if (io_case_on("read_modified")) io_case_read_modified();
      if (io_case_on("same_id")) io_case_same_id();
      if (io_case_on("read_race")) io_case_read_race();
      if (io_case_on("refused")) io_case_refused();
      if (io_case_on("exclusive")) io_case_exclusive();
      if (io_case_on("ecc_errors")) io_case_ecc_errors();
      if (io_case_on("ecc_full_writes")) io_case_ecc_errors(1);
      if (io_case_on("ecc_corrected")) io_case_ecc_corrected();
      if (io_case_on("fill_errors")) io_case_fill_errors();
      model.io_report();
      env.finish();
    endtask

    // Partial write to a line dirty in an L1
    task io_case_partial_dirty();
      for (int round = 0; round < 8; round++) begin
        line_t la = fresh_line(round % geom.banks, round % geom.sets);
        int owner = round % CL2_NCORE;
        int word = $urandom_range(WORDS - 1);
        int size = $urandom_range(3);
        cl2_io_xfer xfer = io_burst(1, {la, 6'b0} + 44'(8 * word), 1 + $urandom_range(3), size, AXI_INCR, 6'(round));
        line_data_t expected;
        bit strobed = 0;
        string what = $sformatf("partial write round %0d line %h", round, la);
        store(owner, la, word);
        env.wait_idle();
        expected = env.agents[owner].contents[la];
        for (int n = 0; n < xfer.count(); n++) begin
          bit [43:0] at = xfer.beat_addr(n);
          bit [31:0] taken = xfer.strb[n] & xfer.lanes(n);
          if (line_t'(at >> 6) != la) continue;
          if (taken != 0) strobed = 1;
          for (int lane = 0; lane < 32; lane++)
            if (taken[lane]) expected[(int'(at[5]) * 32 + lane)*8+:8] = xfer.data[n][lane*8+:8];
        end
        snoops.delete();
        io_run(xfer);
        if (xfer.resp[0] != AXI_OKAY) fail($sformatf("%s: BRESP %0d", what, xfer.resp[0]));
        if (strobed && (env.agents[owner].get_state(la) != MESI_I || snoops_to(la, owner) == 0))
          fail({what, ": owner still holds the line at the B"});
        // A line in which the burst strobes no byte is not accessed
        if (!strobed && (env.agents[owner].get_state(la) == MESI_I || snoops_to(la, owner) != 0))
          fail({what, ": the owner was snooped for a write that strobes no byte of its line"});
        if (model.latest(la) != expected) fail($sformatf("%s: line %h, expected %h", what, model.latest(la), expected));
        for (int w = 0; w < WORDS; w++) load((owner + 1) % CL2_NCORE, la, w);
        env.wait_idle();
        evict_all();
      end
    endtask

    // Full-line write to a line shared by several cores
    task io_case_full_shared();
      for (int round = 0; round < 6; round++) begin
        line_t la = fresh_line(round % geom.banks, round % geom.sets);
        int sharers[$] = '{round % CL2_NCORE, (round + 2) % CL2_NCORE, (round + 5) % CL2_NCORE};
        cl2_io_xfer xfer = io_burst(1, {la, 6'b0}, 2);
        string what = $sformatf("full write round %0d line %h", round, la);
        foreach (xfer.strb[n]) xfer.strb[n] = '1;
        foreach (sharers[i]) begin
          load(sharers[i], la);
          env.wait_idle();
        end
        snoops.delete();
        io_run(xfer);
        if (xfer.resp[0] != AXI_OKAY) fail($sformatf("%s: BRESP %0d", what, xfer.resp[0]));
        foreach (sharers[i])
          if (env.agents[sharers[i]].get_state(la) != MESI_I || snoops_to(la, sharers[i]) == 0)
            fail($sformatf("%s: sharer %0d still holds the line at the B", what, sharers[i]));
        if (model.latest(la) != {xfer.data[1], xfer.data[0]}) fail({what, ": line does not hold the written data"});
        foreach (sharers[i]) load(sharers[i], la, i);
        env.wait_idle();
        evict_all();
      end
    endtask

    // Read of a line modified in an L1 returns the L1's data
    task io_case_read_modified();
      for (int round = 0; round < 8; round++) begin
        line_t la = fresh_line(round % geom.banks, round % geom.sets);
        int owner = (round + 3) % CL2_NCORE;
        cl2_io_xfer xfer = io_burst(0, {la, 6'b0} + 44'(32 * (round % 2)), 2, 5, round % 2 ? AXI_WRAP : AXI_INCR, 6'(round));
        line_data_t data;
        bit [63:0] covered;
        store(owner, la, round % WORDS);
        env.wait_idle();
        io_run(xfer);
        io_bytes(xfer, la, data, covered);
        if (xfer.resp[0] != AXI_OKAY || !io_matches(env.agents[owner].state.exists(la) ? env.agents[owner].contents[la] :
                                                    model.latest(la), data, covered) || covered != '1)
          fail($sformatf("read of a modified line round %0d: resp %0d data %h, L1 holds %h", round, xfer.resp[0], data,
                         model.latest(la)));
        evict_all();
      end
    endtask

    // Writes of one AWID to one line, and to lines in different banks: a
    // core that sees the later burst in one line sees the earlier in the other
    task io_case_same_id();
      for (int round = 0; round < 6; round++) begin
        line_t la, next;
        cl2_io_xfer first, second, third;
        int polls = 0, seen_second = 0;
        do begin
          la = fresh_line(0, round % geom.sets);
          next = la + 1;
        end while (geom.banks > 1 && geom.bank_of(next) == geom.bank_of(la));
        first = io_burst(1, {la, 6'b0}, 4, 5, AXI_INCR, 6'd9);
        second = io_burst(1, {la, 6'b0} + 44'(8 * $urandom_range(7)), 1, 3, AXI_INCR, 6'd9);
        third = io_burst(1, {la, 6'b0}, 2, 5, AXI_INCR, 6'd9);
        foreach (first.strb[n]) first.strb[n] = '1;
        foreach (second.strb[n]) second.strb[n] = second.lanes(n);
        io.push(first);
        io.push(second);
        io.push(third);
        while (third.finished < 0) begin
          // Poll the first line, then the next one
          int core = polls % CL2_NCORE;
          bit later;
          load(core, la, second.addr[5:3]);
          core_idle(core);
          later = env.agents[core].state.exists(la) &&
              env.agents[core].contents[la][second.addr[5:3]*64+:64] == second.data[0][second.addr[4:3]*64+:64];
          load(core, next);
          core_idle(core);
          if (later && env.agents[core].state.exists(next) && env.agents[core].contents[next] != {first.data[3], first.data[2]})
            fail($sformatf("same-ID round %0d: the second burst is visible in %h before the first in %h", round, la, next));
          seen_second += later;
          evict(core, la);
          evict(core, next);
          core_idle(core);
          polls++;
        end
        env.wait_idle();
        $display("same-ID round %0d: %0d polls, %0d saw the second burst", round, polls, seen_second);
        load(1, la);
        env.wait_idle();
        evict_all();
      end
    endtask

    task automatic core_idle(int core);
      do env.wait_cycles(1); while (!env.agents[core].idle());
    endtask

    // Read racing a store of the line's owner
    task io_case_read_race();
      for (int delay = 0; delay < 24; delay++) begin
        line_t la = fresh_line(delay % geom.banks, delay % geom.sets);
        int owner = delay % CL2_NCORE;
        cl2_io_xfer xfer = io_burst(0, {la, 6'b0}, 2, 5, AXI_INCR, 6'(delay % 4));
        load(owner, la);
        env.wait_idle();
        if (delay < 12) begin
          io.push(xfer);
          env.wait_cycles(delay);
          store(owner, la, delay % WORDS);
        end else begin
          store(owner, la, delay % WORDS);
          env.wait_cycles(delay - 12);
          io.push(xfer);
        end
        env.wait_idle();
        if (xfer.resp[0] != AXI_OKAY) fail($sformatf("read race %0d: RRESP %0d", delay, xfer.resp[0]));
        evict_all();
      end
    endtask

    // FIXED and other refused bursts: SLVERR, zero data, nothing written
    task io_case_refused();
      for (int round = 0; round < 8; round++) begin
        line_t la = fresh_line(round % geom.banks, round % geom.sets);
        cl2_io_xfer read = io_burst(0, {la, 6'b0} + 44'(8 * round), 1 + round, 3, AXI_FIXED, 6'(round));
        cl2_io_xfer write = io_burst(1, {la, 6'b0} + 44'(8 * round), 1 + round, 3, AXI_FIXED, 6'(round));
        line_data_t original;
        if (round >= 4) begin
          io_gen.make_illegal(read);
          io_gen.make_illegal(write);
          io_gen.fill_write(write);
        end
        read.expected_resp = AXI_SLVERR;
        write.expected_resp = AXI_SLVERR;
        uncached_line(la, round % 2, round % CL2_NCORE);
        original = model.latest(la);
        io_run(read);
        io_run(write);
        if (model.latest(la) != original) fail("refused write changed the model");
        load((round + 1) % CL2_NCORE, la);
        env.wait_idle();
        if (env.agents[(round + 1) % CL2_NCORE].contents[la] != original) fail($sformatf("refused write %s changed the line",
                                                                                      write.describe()));
        evict_all();
      end
    endtask

    // Exclusive accesses are ordinary ones answered OKAY
    task io_case_exclusive();
      for (int round = 0; round < 4; round++) begin
        line_t la = fresh_line(round % geom.banks, round % geom.sets);
        cl2_io_xfer read = io_burst(0, {la, 6'b0}, 2, 5, AXI_INCR, 6'(round));
        cl2_io_xfer write = io_burst(1, {la, 6'b0}, 1, 3, AXI_INCR, 6'(round));
        read.lock = 1;
        write.lock = 1;
        io_run(read);
        io_run(write);
        if (read.resp[0] != AXI_OKAY || write.resp[0] != AXI_OKAY)
          fail($sformatf("exclusive accesses answered %0d and %0d, OKAY expected", read.resp[0], write.resp[0]));
        load(round % CL2_NCORE, la, 0);
        env.wait_idle();
        evict_all();
      end
    endtask

    // Fill errors under reads and partial writes. The pending fill of the
    // line is given SLVERR or DECERR on its first, second or both beats.
    task io_case_fill_errors();
      int round = 0;
      for (int write = 0; write < 2; write++)
        for (int code = AXI_SLVERR; code <= AXI_DECERR; code++)
          for (int beats = 1; beats < 4; beats++) begin
            line_t la = fresh_line(round % geom.banks, round % geom.sets);
            int port = geom.port_of(la);
            cl2_io_xfer xfer = io_burst(write, {la, 6'b0} + 44'(8 * (round % 8)), 1, 3, AXI_INCR, 6'(round % 16));
            cl2_axi_read fill;
            line_data_t original;
            string what = $sformatf("fill error round %0d %s, fill beats %b answered %0d", round, xfer.describe(),
                                    2'(beats), code);
            xfer.check_resp = 0;
            xfer.failure_known = 1;
            clear_errors();
            original = model.latest(la);
            io.push(xfer);
            do begin
              env.wait_cycles(1);
              fill = pending_fill(la);
            end while (fill == null && xfer.finished < 0);
            if (fill == null) fail({what, ": answered without a fill"});
            if (beats[0]) fill.resp[0] = 2'(code);
            if (beats[1]) fill.resp[1] = 2'(code);
            while (xfer.finished < 0) env.wait_cycles(1);
            env.wait_idle();
            foreach (xfer.resp[i])
              if (xfer.resp[i] != 2'(code)) fail($sformatf("%s: response %0d, %0d expected", what, xfer.resp[i], code));
            expect_log(what, LOG_FILL_BUS, la);
            expect_counts(what, 0, 0, 1);
            io_case_unchanged(la, original, what);
            round++;
          end
      clear_errors();
    endtask

    // The fill of a line still waiting for its R beats
    function cl2_axi_read pending_fill(line_t la);
      cl2_axi_memory mem = env.mems[geom.port_of(la)];
      foreach (mem.reads[i]) if (mem.reads[i].line == la) return mem.reads[i];
      return null;
    endfunction

    // Uncorrectable words under reads and partial writes, or with
    // full_writes set under full-line writes
    task io_case_ecc_errors(bit full_writes = 0);
      if (!env.build.has_ecc) fail("the build has no ECC");
      for (int round = 0; round < 4; round++) begin
        int kind = full_writes ? 2 : round % 2;
        line_t la = fresh_line(round % geom.banks, round % geom.sets);
        int word = round % WORDS;
        cl2_io_xfer xfer;
        line_data_t original;
        bit [ECC_ROW_W-1:0] row;
        int way, writes;
        string what;
        if (kind == 0) xfer = io_burst(0, {la, 6'b0} + 44'(8 * word), 1, 3, AXI_INCR, 6'(round));
        else if (kind == 1) xfer = io_burst(1, {la, 6'b0} + 44'(8 * word), 1, 3, AXI_INCR, 6'(round));
        else begin
          xfer = io_burst(1, {la, 6'b0}, 2, 5, AXI_INCR, 6'(round));
          foreach (xfer.strb[n]) xfer.strb[n] = '1;
        end
        what = $sformatf("ECC round %0d %s", round, xfer.describe());
        xfer.check_resp = 0;
        xfer.failure_known = 1;
        uncached_line(la, 0, round % CL2_NCORE);
        way = find_way(la);
        ecc.flip(la, way, word, 5);
        ecc.flip(la, way, word, 40);
        row = ecc.snapshot(la, way);
        model.ecc_bad[la] = 1;
        original = model.latest(la);
        clear_errors();
        io_run(xfer);
        env.wait_idle();

        // A write with an uncorrectable word gets at least SLVERR
        foreach (xfer.resp[i])
          if (!(xfer.resp[i] == AXI_SLVERR || (kind > 0 && xfer.resp[i] == AXI_DECERR)))
            fail($sformatf("%s: response %0d, SLVERR expected", what, xfer.resp[i]));
        if (ecc.way_of(la) != way || ecc.snapshot(la, way) != row) fail({what, ": line written"});
        expect_log(what, LOG_ECC_UNCORR, la);
        evict_from_l2(la, writes);
        model.ecc_bad.delete(la);
        clear_errors();
        io_case_unchanged(la, original, what);
      end
    endtask

    // A single-bit error under a one-word read and under a partial write of
    // the word that holds it or of another word. Each access logs one
    // corrected error and uses the corrected line. A read leaves the error
    // in the array, and the merge of a partial write writes the whole line
    // with fresh check bits.
    task io_case_ecc_corrected();
      if (!env.build.has_ecc) fail("the build has no ECC");
      for (int round = 0; round < 6; round++) begin
        int kind = round % 3;
        line_t la = fresh_line(round % geom.banks, (round + 1) % geom.sets);
        int word = $urandom_range(WORDS - 1);
        int error_word = (kind == 2) ? (word + 1 + $urandom_range(WORDS - 2)) % WORDS : word;
        int position = random_position(round / 3);
        bit [7:0] syndrome = cl2_ecc_injector::syndrome_of('{position});
        cl2_io_xfer xfer = io_burst(kind != 0, {la, 6'b0} + 44'(8 * word), 1, 3, AXI_INCR, 6'(round));
        line_data_t expected;
        int way;
        string what;
        if (kind != 0) xfer.strb[0] = 32'h5555_5555;
        what = $sformatf("corrected round %0d %s error word %0d position %0d", round, xfer.describe(), error_word, position);
        uncached_line(la, round % 2, round % CL2_NCORE);
        way = find_way(la);
        ecc.flip(la, way, error_word, position);
        expected = model.latest(la);
        for (int lane = 0; lane < 8; lane++)
          if (kind != 0 && xfer.strb[0][(8 * word) % 32 + lane])
            expected[(8 * word + lane)*8+:8] = xfer.data[0][((8 * word) % 32 + lane)*8+:8];
        clear_errors();
        io_run(xfer);
        env.wait_idle();

        if (xfer.resp[0] != AXI_OKAY) fail($sformatf("%s: response %0d, OKAY expected", what, xfer.resp[0]));
        expect_log(what, LOG_ECC_CORR, la, syndrome);
        expect_counts(what, 1, 0);
        if (model.latest(la) != expected) fail({what, ": model line differs from the merged line"});
        if (ecc.way_of(la) != way) fail({what, ": line moved"});
        if (kind == 0) begin
          if (ecc.stored_syndrome(la, way, error_word) != syndrome) fail({what, ": error left the array after a read"});
        end else begin
          if (ecc.stored_data(la, way) != expected) fail({what, ": array does not hold the merged line"});
          for (int w = 0; w < WORDS; w++)
            if (ecc.stored_syndrome(la, way, w) != 0)
              fail($sformatf("%s: word %0d not written with fresh check bits", what, w));
        end

        // A core reads the line, logging the error again only after a read
        clear_errors();
        load(6, la, error_word);
        env.wait_idle();
        if (last(6, la).rsp_status != CL2_STATUS_OKAY || env.agents[6].contents[la] != expected)
          fail({what, ": core read of the line"});
        if (kind == 0) expect_counts({what, " core read"}, 1, 0);
        else expect_no_log({what, " core read"});
        evict_all();
      end
    endtask

    // A core reads the line back as it was before the failed access
    task io_case_unchanged(line_t la, line_data_t original, string what);
      if (model.latest(la) != original) fail({what, ": model line changed"});
      load(6, la);
      env.wait_idle();
      if (last(6, la).rsp_status != CL2_STATUS_OKAY || env.agents[6].contents[la] != original)
        fail({what, ": line not as it was before the failed access"});
      evict_all();
    endtask

    // Reset in the middle of bursts, then bursts offered from the first
    // cycle after reset, which wait for the ready signals until INIT_DONE
    task test_io_reset();
      line_t pool[$];
      longint release_cycle;
      cl2_io_xfer first[4];
      set_latency(2, 60);
      io_setup();
      bring_up();
      env.make_pool(pool, 32, geom.sets < 4 ? geom.sets : 4, geom.banks);
      for (int round = 0; round < 3; round++) begin
        fork
          begin
            fork
              env.random_traffic(pool, 200);
              forever begin
                bit write = $urandom_range(1);
                io.push(io_gen.make(write, pool[$urandom_range(pool.size() - 1)], 6'($urandom_range(3))));
                env.wait_cycles($urandom_range(6));
              end
              env.wait_cycles(300 + $urandom_range(400));
            join_any
            disable fork;
          end
        join
        $display("[%0d] reset with %0d reads and %0d writes open", env.cycle, io.reads_open.size(), io.writes_open.size());
        io.valid_gap_pct = 0;
        env.reset_block(3 + round);
        release_cycle = env.cycle;
        for (int i = 0; i < 4; i++) begin
          first[i] = io_gen.make(i % 2, pool[i], 6'(i));
          io.push(first[i]);
        end
        env.wait_credits();
        env.wait_idle();
        io.valid_gap_pct = 20;
        if (first[0].offered != release_cycle + 1 || first[1].offered != release_cycle + 1)
          fail($sformatf("first read and write offered %0d and %0d cycles after release, 1 expected",
                         first[0].offered - release_cycle, first[1].offered - release_cycle));
        if (io.first_ready < release_cycle + geom.sets)
          fail($sformatf("I/O port ready %0d cycles after release, before the tags can be initialized",
                         io.first_ready - release_cycle));
        $display("I/O port ready %0d cycles after release", io.first_ready - release_cycle);
        env.random_traffic(pool, 50);
        env.wait_idle();
      end
      env.finish();
    endtask

    `include "dv/top/cl2_mnt_tests.svh"
    `include "dv/top/cl2_stress_tests.svh"
    `include "dv/top/cl2_victim_ram_tests.svh"
    `include "dv/top/cl2_cov_tests.svh"
    `include "dv/top/cl2_review_tests.svh"
    `include "dv/top/cl2_hot_line_tests.svh"
    `include "dv/top/cl2_spec_tests.svh"
    `include "dv/top/cl2_io_regs_tests.svh"
    `include "dv/top/cl2_bank_probe_tests.svh"
    `include "dv/top/cl2_io_slot_tests.svh"
    `include "dv/top/cl2_link_tests.svh"
    `include "dv/top/cl2_answer_tests.svh"
    `include "dv/top/cl2_overtake_tests.svh"
    `include "dv/top/cl2_snoop_order_tests.svh"
  endclass

endpackage
