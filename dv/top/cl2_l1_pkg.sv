package cl2_l1_pkg;

  import cl2_ref_pkg::*;

  // AGENT SETTINGS
  class cl2_l1_knobs;
    int capacity = 6;  // lines an L1 may hold or be filling
    int max_outstanding = 4;  // requests in flight
    int snp_credits = 2;  // credits the L1 hands out
    int rsp_credits = 2;
    int credit_delay = 0;  // extra cycles before a SNP or RSP credit returns
    int ack_delay = 0;  // extra cycles before a CompAck
    int snoop_delay = 0;  // extra cycles before a snoop is answered
    int req_pct = 100;  // chance a queued request goes out in a cycle with a credit
    int srsp_pct = 100;
    int evict_permille = 0;  // spontaneous eviction chance per cycle
    int drop_on_shared_pct = 0;  // chance of answering a SnpShared with an I response
    int early_srsp_pct = 0;  // chance per free SRSP cycle of a response to no outstanding snoop
    bit early_srsp_meet = 0;  // a stray may go in a cycle in which its snoop can come
    bit [CL2_NCORE-1:0] slow_cores = 0;  // cores that answer snoops late
    int slow_snoop_min = 100;  // cycles before a slow core answers
    int slow_snoop_max = 400;
    int release_wanted_pct = 0;  // chance per cycle of releasing a line another core waits for
    int release_wanted_age = 24;  // cycles the other core's request has been open
    int rerequest_pct = 0;  // chance of asking again for a line so released
  endclass

  typedef enum {
    OP_LOAD,
    OP_STORE,
    OP_EVICT,
    OP_AMO
  } op_kind_t;

  class cl2_l1_op;
    op_kind_t kind;
    line_t line;
    int word;

    function new(op_kind_t kind, line_t line, int word = 0);
      this.kind = kind;
      this.line = line;
      this.word = word;
    endfunction
  endclass

  function automatic cl2_l1_op l1_op(op_kind_t kind, line_t line, int word = 0);
    cl2_l1_op op = new(kind, line, word);
    return op;
  endfunction

  // One request as the agent sees it, with its timing
  class cl2_l1_request;
    cl2_request req;
    cl2_l1_op op;
    longint req_cycle = -1;
    longint first_beat_cycle = -1;
    bit [2:0] rsp_opcode;
    bit [1:0] rsp_status;
  endclass

  class cl2_srsp_message;
    bit [2:0] opcode;
    line_t line;
    bit [7:0] stag;
    bit [5:0] txn;
    line_data_t data;
    bit answer;  // answers a snoop the core received
  endclass

  class cl2_snoop;
    bit opcode;
    line_t line;
    bit [7:0] stag;
    longint due;
  endclass

  // Recent snoops at every core port, shared by the agents
  class cl2_seen_snoop;
    int core;
    line_t line;
    bit [7:0] stag;
    longint cycle;

    function new(int core, line_t line, bit [7:0] stag, longint cycle);
      this.core = core;
      this.line = line;
      this.stag = stag;
      this.cycle = cycle;
    endfunction
  endclass

  class cl2_snoop_board;
    cl2_seen_snoop seen[$];
    int limit = 64;

    function void add(cl2_seen_snoop entry);
      seen.push_back(entry);
      if (seen.size() > limit) void'(seen.pop_front());
    endfunction
  endclass

  class cl2_ack;
    bit [6:0] ctag;
    line_t line;
    longint due;
  endclass

  class cl2_rsp_message;
    bit [2:0] opcode;
    bit [1:0] status;
    bit [5:0] txn;
    bit [6:0] ctag;
    bit first_half;
    int beats;
    line_data_t data;
    longint first_cycle;
  endclass

  // L1 AGENT
  // An active L1 with its own MESI state per line. Everything is decided in
  // drive() before a clock edge and observed in sample() just before the
  // next one, so a message seen at edge t can be answered at edge t+1.
  class cl2_l1_agent;
    int id;
    virtual cl2_core_if vif;
    cl2_ref_model model;
    cl2_invariant_checker invariants;
    cl2_l1_knobs knobs;
    longint cycle;

    // L1 CONTENTS
    mesi_t state[line_t];
    line_data_t contents[line_t];

    // OPERATIONS
    cl2_l1_op ops[$];
    cl2_l1_request busy[line_t];  // line with a request in flight
    bit releasing[line_t];  // line with a WriteBack or Evict in flight
    cl2_l1_request by_txn[int];
    int free_req_txn[$];
    int free_rel_txn[$];
    longint serial;

    // CHANNELS
    bit link_up;
    bit was_linked;
    int req_credits;
    int srsp_credits;
    int ack_credits;
    int snp_credits_at_l2;  // handed out and not yet used by a snoop
    int rsp_credits_at_l2;
    int snp_unreturned;  // credits still to hand out
    int rsp_unreturned;
    longint snp_return[$];  // cycles at which a used credit may go back
    longint rsp_return[$];
    cl2_request req_queue[$];
    cl2_srsp_message srsp_queue[$];
    cl2_srsp_message srsp_current;
    cl2_snoop snoops[$];
    cl2_ack acks[$];
    cl2_rsp_message rsp_current;

    // LOG
    cl2_l1_request done[$];
    longint first_req_credit_cycle = -1;
    int loads_done;
    int stores_done;
    int error_grants;
    int amo_results;

    function new(int id, virtual cl2_core_if vif, cl2_ref_model model, cl2_invariant_checker invariants,
                 cl2_l1_knobs knobs);
      this.id = id;
      this.vif = vif;
      this.model = model;
      this.invariants = invariants;
      this.knobs = knobs;
      drop_all();
      vif.link_core_ready = 0;
      drive_idle();
    endfunction

    int trace;  // print every message of this core

    function void note(string message);
      if (trace) $display("[%0d] core %0d %s", cycle, id, message);
    endfunction

    function void fail(string message);
      model.error($sformatf("core %0d: %s", id, message));
    endfunction

    function bit chance(int pct);
      return $urandom_range(99) < pct;
    endfunction

    // State for the L2 is dropped when its link goes down
    function void drop_all();
      state.delete();
      contents.delete();
      ops.delete();
      busy.delete();
      releasing.delete();
      by_txn.delete();
      free_req_txn.delete();
      free_rel_txn.delete();
      for (int t = 0; t < 32; t++) free_req_txn.push_back(t);
      for (int t = 32; t < 64; t++) free_rel_txn.push_back(t);
      req_credits = 0;
      srsp_credits = 0;
      ack_credits = 0;
      snp_credits_at_l2 = 0;
      rsp_credits_at_l2 = 0;
      snp_unreturned = knobs.snp_credits;
      rsp_unreturned = knobs.rsp_credits;
      snp_return.delete();
      rsp_return.delete();
      req_queue.delete();
      srsp_queue.delete();
      srsp_current = null;
      snoops.delete();
      acks.delete();
      rsp_current = null;
      first_req_credit_cycle = -1;
      own_snoops.delete();
      model.port_drop(id);
    endfunction

    function mesi_t get_state(line_t la);
      return state.exists(la) ? state[la] : MESI_I;
    endfunction

    function void set_state(line_t la, mesi_t value);
      state[la] = value;
      if (value == MESI_I) begin
        state.delete(la);
        contents.delete(la);
      end
      invariants.touch(la);
    endfunction

    function int resident();
      int count = 0;
      foreach (busy[la])
        if (!state.exists(la) && busy[la].req.opcode inside {CL2_REQ_READ_SHARED, CL2_REQ_READ_UNIQUE}) count++;
      return state.num() + count;
    endfunction

    function void dump();
      $display("core %0d: ops %0d, credits req %0d srsp %0d ack %0d, at L2 snp %0d rsp %0d, queues req %0d srsp %0d snp %0d ack %0d",
               id, ops.size(), req_credits, srsp_credits, ack_credits, snp_credits_at_l2, rsp_credits_at_l2,
               req_queue.size(), srsp_queue.size(), snoops.size(), acks.size());
      foreach (busy[la])
        $display("  %s %h txn %0d sent at %0d, first beat %0d", cl2_ref_model::req_name(busy[la].req.opcode), la,
                 busy[la].req.txn, busy[la].req_cycle, busy[la].first_beat_cycle);
      foreach (releasing[la]) $display("  release of %h awaits WbAck", la);
    endfunction

    function bit idle();
      return ops.size() == 0 && busy.num() == 0 && releasing.num() == 0 && req_queue.size() == 0 &&
          srsp_queue.size() == 0 && srsp_current == null && snoops.size() == 0 && acks.size() == 0 &&
          rsp_current == null;
    endfunction

    function void push(cl2_l1_op op);
      ops.push_back(op);
    endfunction

    // OPERATIONS
    function void do_store(line_t la, int word);
      word_t value = cl2_ref_model::store_value(id, ++serial);
      set_state(la, MESI_M);
      contents[la][word*64+:64] = value;
      model.store(id, la, word, value);
      stores_done++;
    endfunction

    function void do_load(line_t la, int word);
      model.load(id, la, word, contents[la][word*64+:64]);
      loads_done++;
    endfunction

    function void release_line(line_t la);
      cl2_srsp_message message = new();
      mesi_t current_state = get_state(la);
      message.line = la;
      message.txn = 6'(free_rel_txn.pop_front());
      message.opcode = (current_state == MESI_M) ? CL2_SRSP_WRITEBACK : CL2_SRSP_EVICT;
      if (current_state == MESI_M) message.data = contents[la];
      model.release_line(id, current_state == MESI_M, la, message.txn, message.data);
      releasing[la] = 1;
      set_state(la, MESI_I);
      srsp_queue.push_back(message);
    endfunction

    // A clean or dirty line that has nothing in flight
    function bit pick_victim(output line_t victim, input line_t keep);
      line_t candidates[$];
      foreach (state[la]) if (la != keep && !busy.exists(la) && !releasing.exists(la)) candidates.push_back(la);
      if (candidates.size() == 0) return 0;
      victim = candidates[$urandom_range(candidates.size() - 1)];
      return 1;
    endfunction

    function void send_request(cl2_l1_op op, bit [1:0] opcode);
      cl2_l1_request entry = new();
      cl2_request req = new();
      req.core = id;
      req.opcode = opcode;
      req.line = op.line;
      req.txn = 6'(free_req_txn.pop_front());
      if (opcode == CL2_REQ_AMO) begin
        req.amo_op = 4'($urandom_range(8));
        req.amo_size = 1'($urandom_range(1));
        req.amo_data = {$urandom(), $urandom()};
      end
      entry.req = req;
      entry.op = op;
      busy[op.line] = entry;
      by_txn[int'(req.txn)] = entry;
      req_queue.push_back(req);
    endfunction

    // Starts an operation if its line and the L1 allow it
    function bit try_start(cl2_l1_op op);
      mesi_t current_state = get_state(op.line);
      bit needs_fill;
      if (busy.exists(op.line) || releasing.exists(op.line)) return 0;
      case (op.kind)
        OP_EVICT: begin
          if (current_state == MESI_I) return 1;
          if (free_rel_txn.size() == 0) return 0;
          release_line(op.line);
          return 1;
        end
        OP_LOAD:
        if (current_state != MESI_I) begin
          do_load(op.line, op.word);
          return 1;
        end
        OP_STORE:
        if (current_state inside {MESI_E, MESI_M}) begin
          do_store(op.line, op.word);
          return 1;
        end
        default: ;
      endcase
      // A release txn is kept in reserve for a capacity victim
      if (busy.num() >= knobs.max_outstanding || free_req_txn.size() == 0 || free_rel_txn.size() == 0) return 0;
      if (op.kind == OP_AMO) begin
        if (current_state != MESI_I) return 1;
        send_request(op, CL2_REQ_AMO);
        return 1;
      end
      needs_fill = (current_state == MESI_I);
      if (needs_fill && resident() >= knobs.capacity) begin
        line_t victim;
        if (!pick_victim(victim, op.line)) return 0;
        release_line(victim);
      end
      if (op.kind == OP_LOAD) send_request(op, CL2_REQ_READ_SHARED);
      else send_request(op, needs_fill ? CL2_REQ_READ_UNIQUE : CL2_REQ_CLEAN_UNIQUE);
      return 1;
    endfunction

    // RELEASES OF WANTED LINES
    // A line that another core has asked for some time ago is likely to
    // have a snoop of this core decided in its bank. While this core still
    // owes that bank the answer to another snoop, the decided snoop waits,
    // and a release of the line overtakes it. Such lines go first.
    function bit wanted(line_t la);
      for (int c = 0; c < CL2_NCORE; c++)
        if (c != id)
          foreach (model.outstanding[c][t])
            if (model.outstanding[c][t].line == la && model.outstanding[c][t].cycle + knobs.release_wanted_age <= cycle)
              return 1;
      return 0;
    endfunction

    function void release_wanted();
      line_t behind[$];
      line_t others[$];
      line_t pick;
      bit owed[int];
      foreach (snoops[i]) owed[int'(snoops[i].stag[7:6])] = 1;
      foreach (state[la]) begin
        bit snooped = 0;
        if (busy.exists(la) || releasing.exists(la) || !wanted(la)) continue;
        foreach (snoops[i]) if (snoops[i].line == la) snooped = 1;
        if (!snooped && owed.exists(model.geom.bank_of(la))) behind.push_back(la);
        else others.push_back(la);
      end
      if (behind.size() > 0) pick = behind[$urandom_range(behind.size() - 1)];
      else if (others.size() > 0) pick = others[$urandom_range(others.size() - 1)];
      else return;
      note($sformatf("releases %h, which another core waits for", pick));
      release_line(pick);
      if (chance(knobs.rerequest_pct)) push(l1_op(chance(50) ? OP_STORE : OP_LOAD, pick, $urandom_range(WORDS - 1)));
    endfunction

    function void start_ops();
      line_t blocked[line_t];
      for (int i = 0; i < ops.size(); i++) begin
        if (blocked.exists(ops[i].line)) continue;
        if (try_start(ops[i])) begin
          ops.delete(i);
          return;
        end
        blocked[ops[i].line] = 1;
      end
    endfunction

    // CHOSEN SNOOP ANSWERS
    // A test may queue the answers to the next snoops of a line, legal or
    // not. An S answer to a SnpInvalidate still drops the copy, because the
    // L2 takes it for an I answer.
    bit [2:0] chosen_answers[line_t][$];

    function void choose_answer(line_t la, bit [2:0] opcode);
      chosen_answers[la].push_back(opcode);
    endfunction

    function void answer_chosen(cl2_snoop snoop);
      cl2_srsp_message message = new();
      bit [2:0] opcode = chosen_answers[snoop.line].pop_front();
      bit keeps_copy = (snoop.opcode == CL2_SNP_SHARED) && (opcode inside {CL2_SRSP_SHARED, CL2_SRSP_SHARED_DATA});
      if (chosen_answers[snoop.line].size() == 0) chosen_answers.delete(snoop.line);
      message.line = snoop.line;
      message.stag = snoop.stag;
      message.opcode = opcode;
      message.answer = 1;
      if (opcode inside {CL2_SRSP_INV_DATA, CL2_SRSP_SHARED_DATA}) message.data = contents[snoop.line];
      note($sformatf("chosen answer %0d to snoop %0d of %h in %s", opcode, snoop.opcode, snoop.line,
                     get_state(snoop.line).name()));
      model.snoop_answer(id, snoop.opcode, opcode, snoop.line, message.data);
      if (keeps_copy) set_state(snoop.line, MESI_S);
      else if (get_state(snoop.line) != MESI_I) set_state(snoop.line, MESI_I);
      srsp_queue.push_back(message);
      snp_return.push_back(cycle + $urandom_range(knobs.credit_delay));
    endfunction

    // SNOOPS
    function void answer_snoop(cl2_snoop snoop);
      cl2_srsp_message message = new();
      mesi_t current_state = get_state(snoop.line);
      // An E copy may answer with or without its clean data, and any copy
      // may go to I on a SnpShared.
      bit with_data = (current_state == MESI_M) || (current_state == MESI_E && chance(50));
      bit to_invalid = (snoop.opcode == CL2_SNP_INVALIDATE) || chance(knobs.drop_on_shared_pct);
      if (chosen_answers.exists(snoop.line)) begin
        answer_chosen(snoop);
        return;
      end
      message.line = snoop.line;
      message.stag = snoop.stag;
      message.answer = 1;
      if (!to_invalid) begin
        case (current_state)
          MESI_M, MESI_E: message.opcode = with_data ? CL2_SRSP_SHARED_DATA : CL2_SRSP_SHARED;
          MESI_S: message.opcode = CL2_SRSP_SHARED;
          default: message.opcode = CL2_SRSP_INV;
        endcase
      end else begin
        message.opcode = with_data ? CL2_SRSP_INV_DATA : CL2_SRSP_INV;
      end
      if (with_data) message.data = contents[snoop.line];
      model.snoop_response(id, message.opcode, snoop.line, message.data);
      if (message.opcode inside {CL2_SRSP_SHARED, CL2_SRSP_SHARED_DATA}) set_state(snoop.line, MESI_S);
      else if (current_state != MESI_I) set_state(snoop.line, MESI_I);
      srsp_queue.push_back(message);
      snp_return.push_back(cycle + $urandom_range(knobs.credit_delay));
    endfunction

    // STRAY SNOOP RESPONSES
    // With early_srsp_pct set the core now and then sends a snoop response
    // that answers no snoop outstanding at its port. Most of them carry a
    // tag that may soon come back on SNP: that of a snoop another core just
    // got for a line this core holds, or of an earlier snoop of this core.
    // The others name any entry of a bank, or a bank the build lacks.
    typedef enum {
      STRAY_SHARER,  // snoop of another core for a line this core holds
      STRAY_OWN,  // earlier snoop of this core
      STRAY_OTHER,  // snoop of another core
      STRAY_ANY,  // any index of a bank of the build
      STRAY_ABSENT  // bank the build lacks
    } stray_kind_t;

    cl2_snoop_board board;
    cl2_seen_snoop own_snoops[$];  // recent snoops of this core

    function bit [7:0] stray_tag(output line_t la, output stray_kind_t kind);
      cl2_seen_snoop candidates[$];
      int banks = model.geom.banks;
      int roll = $urandom_range(99);
      kind = roll < 40 ? STRAY_SHARER : roll < 65 ? STRAY_OWN : roll < 80 ? STRAY_OTHER : STRAY_ANY;
      case (kind)
        STRAY_SHARER:
        foreach (board.seen[i])
          if (board.seen[i].core != id && cycle - board.seen[i].cycle < 128 && get_state(board.seen[i].line) != MESI_I)
            candidates.push_back(board.seen[i]);
        STRAY_OWN: candidates = own_snoops;
        STRAY_OTHER: foreach (board.seen[i]) if (board.seen[i].core != id) candidates.push_back(board.seen[i]);
        default: ;
      endcase
      if (candidates.size() > 0) begin
        cl2_seen_snoop pick = candidates[$urandom_range(candidates.size() - 1)];
        la = pick.line;
        return pick.stag;
      end
      la = line_t'({$urandom(), $urandom()});
      if (banks < 4 && roll >= 90) begin
        kind = STRAY_ABSENT;
        return {2'($urandom_range(3, banks)), 6'($urandom_range(63))};
      end
      kind = STRAY_ANY;
      return {2'($urandom_range(banks - 1)), 6'($urandom_range(63))};
    endfunction

    // A SnpRespI that any snoop of the bank could take as its answer: no
    // line of the bank is M, and no WriteBack or Evict of one waits to go
    function bit answers_bank(int bank);
      foreach (state[la]) if (state[la] == MESI_M && model.geom.bank_of(la) == bank) return 0;
      foreach (srsp_queue[i])
        if (srsp_queue[i].opcode inside {CL2_SRSP_WRITEBACK, CL2_SRSP_EVICT} &&
            model.geom.bank_of(srsp_queue[i].line) == bank)
          return 0;
      return 1;
    endfunction

    // A snoop sent in the stray's first cycle with the stray's tag takes
    // the stray as its answer, and the L2 can send one only while it holds
    // an SNP credit. A stray that may meet its snoop is therefore sent while
    // the L2 holds no credit, and a data stray only when it also gets none
    // in that cycle. With early_srsp_meet set, a SnpRespI that any snoop of
    // its bank may take also goes while the L2 holds credits. A tag of a
    // bank the build lacks never meets a snoop.
    function cl2_srsp_message stray_message(bit snoop_now, bit snoop_next);
      cl2_srsp_message message = new();
      stray_kind_t kind;
      bit [7:0] stag = stray_tag(message.line, kind);
      bit [2:0] opcode = 3'($urandom_range(3));
      if (model.port_snoops[id].exists(int'(stag))) return null;
      if (kind != STRAY_ABSENT) begin
        if (opcode inside {CL2_SRSP_INV_DATA, CL2_SRSP_SHARED_DATA} && snoop_next) opcode = 3'($urandom_range(1));
        if (snoop_now) begin
          if (!knobs.early_srsp_meet) return null;
          if (!answers_bank(int'(stag[7:6]))) return null;
          opcode = CL2_SRSP_INV;
        end
      end
      message.opcode = opcode;
      message.stag = stag;
      if (opcode inside {CL2_SRSP_INV_DATA, CL2_SRSP_SHARED_DATA})
        for (int w = 0; w < WORDS; w++) message.data[w*64+:64] = {$urandom(), $urandom()};
      note($sformatf("stray response %0d %h tag %h (%s)", opcode, message.line, stag, kind.name()));
      return message;
    endfunction

    // A stray sent in this cycle with the snoop's tag has answered it. The
    // copy goes to the state the model gave it, and the snoop needs no
    // answer of its own.
    function void take_stray_answer(cl2_snoop snoop);
      mesi_t left = model.holder_state(id, snoop.line);
      note($sformatf("snoop %h tag %h answered by the stray of this cycle", snoop.line, snoop.stag));
      if (get_state(snoop.line) != left) set_state(snoop.line, left);
      snp_return.push_back(cycle + $urandom_range(knobs.credit_delay));
    endfunction

    // RESPONSES
    function void finish_response(cl2_rsp_message message);
      cl2_response rsp = new();
      cl2_l1_request entry;
      mesi_t granted;
      line_t la;
      rsp.core = id;
      rsp.opcode = message.opcode;
      rsp.status = message.status;
      rsp.txn = message.txn;
      rsp.ctag = message.ctag;
      rsp.data = message.data;
      rsp.first_cycle = message.first_cycle;
      rsp_return.push_back(cycle + $urandom_range(knobs.credit_delay));

      if (message.opcode == CL2_RSP_WB_ACK) begin
        line_t released;
        bit found = model.releases[id].exists(int'(message.txn));
        if (found) released = model.releases[id][int'(message.txn)];
        void'(model.response(rsp));
        if (found) begin
          releasing.delete(released);
          free_rel_txn.push_back(int'(message.txn));
        end
        return;
      end

      if (!by_txn.exists(int'(message.txn))) begin
        void'(model.response(rsp));
        return;
      end
      entry = by_txn[int'(message.txn)];
      la = entry.req.line;
      granted = model.response(rsp);
      entry.rsp_opcode = message.opcode;
      entry.rsp_status = message.status;
      by_txn.delete(int'(message.txn));
      free_req_txn.push_back(int'(message.txn));
      done.push_back(entry);

      // The line stays busy until its CompAck has gone out
      if (message.opcode inside {CL2_RSP_DATA_SHARED, CL2_RSP_DATA_UNIQUE, CL2_RSP_UPGRADE_ACK}) begin
        cl2_ack ack = new();
        ack.ctag = message.ctag;
        ack.line = la;
        ack.due = cycle + 1 + $urandom_range(knobs.ack_delay);
        acks.push_back(ack);
      end else busy.delete(la);
      if (entry.req.opcode == CL2_REQ_AMO) begin
        amo_results++;
        return;
      end
      if (message.status != CL2_STATUS_OKAY || granted == MESI_I) begin
        error_grants++;
        return;
      end
      if (message.opcode != CL2_RSP_UPGRADE_ACK) contents[la] = message.data;
      set_state(la, granted);
      if (entry.op.kind == OP_LOAD) do_load(la, entry.op.word);
      else do_store(la, entry.op.word);
    endfunction

    function void take_rsp_beat();
      bit data_message;
      if (rsp_current == null) begin
        rsp_current = new();
        rsp_current.opcode = vif.rsp_opcode;
        rsp_current.status = vif.rsp_status;
        rsp_current.txn = vif.rsp_txn;
        rsp_current.ctag = vif.rsp_ctag;
        rsp_current.first_half = vif.rsp_half;
        rsp_current.first_cycle = cycle;
        if (rsp_credits_at_l2 == 0) fail("RSP message without a credit");
        else rsp_credits_at_l2--;
        if (vif.rsp_opcode inside {CL2_RSP_DATA_SHARED, CL2_RSP_DATA_UNIQUE, CL2_RSP_UPGRADE_ACK} &&
            by_txn.exists(int'(vif.rsp_txn))) begin
          cl2_l1_request entry = by_txn[int'(vif.rsp_txn)];
          entry.first_beat_cycle = cycle;
          if (vif.rsp_opcode != CL2_RSP_UPGRADE_ACK && vif.rsp_half != entry.op.word[2])
            fail($sformatf("grant for %h starts with half %0d, critical half is %0d", entry.req.line, vif.rsp_half,
                           entry.op.word[2]));
        end
        if (vif.rsp_opcode == CL2_RSP_AMO_RESULT && by_txn.exists(int'(vif.rsp_txn)))
          by_txn[int'(vif.rsp_txn)].first_beat_cycle = cycle;
      end else begin
        if (vif.rsp_opcode != rsp_current.opcode || vif.rsp_txn != rsp_current.txn ||
            vif.rsp_status != rsp_current.status || vif.rsp_ctag != rsp_current.ctag)
          fail("RSP header changed between beats");
        if (vif.rsp_half == rsp_current.first_half) fail("RSP second beat repeats the half");
      end
      data_message = rsp_current.opcode inside {CL2_RSP_DATA_SHARED, CL2_RSP_DATA_UNIQUE};
      rsp_current.data[vif.rsp_half*256+:256] = vif.rsp_data;
      rsp_current.beats++;
      if (vif.rsp_last != (!data_message || rsp_current.beats == 2))
        fail($sformatf("RSP %s last=%0d on beat %0d", cl2_ref_model::rsp_name(rsp_current.opcode), vif.rsp_last,
                       rsp_current.beats));
      if (vif.rsp_last || rsp_current.beats == 2) begin
        cl2_rsp_message message = rsp_current;
        rsp_current = null;
        finish_response(message);
      end
    endfunction

    // DRIVE
    function void drive_idle();
      vif.req_valid = 0;
      vif.snp_credit = 0;
      vif.srsp_valid = 0;
      vif.rsp_credit = 0;
      vif.ack_valid = 0;
    endfunction

    function void drive(longint now);
      bit snoop_now = snp_credits_at_l2 > 0;  // the L2 may send a snoop this cycle
      cycle = now;
      drive_idle();
      if (!link_up) return;

      // Returned and initial credits
      if (snp_unreturned > 0 || (snp_return.size() > 0 && snp_return[0] <= cycle)) begin
        vif.snp_credit = 1;
        if (snp_unreturned > 0) snp_unreturned--;
        else void'(snp_return.pop_front());
        snp_credits_at_l2++;
      end
      if (rsp_unreturned > 0 || (rsp_return.size() > 0 && rsp_return[0] <= cycle)) begin
        vif.rsp_credit = 1;
        if (rsp_unreturned > 0) rsp_unreturned--;
        else void'(rsp_return.pop_front());
        rsp_credits_at_l2++;
      end

      // Snoops are answered ahead of everything the core wants
      while (snoops.size() > 0 && snoops[0].due <= cycle) answer_snoop(snoops.pop_front());

      // Own work
      if (knobs.evict_permille > 0 && $urandom_range(999) < knobs.evict_permille && free_rel_txn.size() > 0) begin
        line_t victim;
        if (pick_victim(victim, '1)) release_line(victim);
      end
      if (knobs.release_wanted_pct > 0 && chance(knobs.release_wanted_pct) && free_rel_txn.size() > 0) release_wanted();
      start_ops();

      // REQ
      if (req_credits > 0 && req_queue.size() > 0 && chance(knobs.req_pct)) begin
        cl2_request req = req_queue.pop_front();
        vif.req_valid = 1;
        vif.req_opcode = req.opcode;
        vif.req_addr = {req.line, 3'(by_txn[int'(req.txn)].op.word), 3'b000};
        vif.req_txn = req.txn;
        vif.req_amo_op = req.amo_op;
        vif.req_amo_size = req.amo_size;
        vif.req_amo_data = req.amo_data;
        req_credits--;
        model.request(req);
        by_txn[int'(req.txn)].req_cycle = cycle;
      end

      // SRSP, data messages on consecutive cycles
      begin
        cl2_srsp_message message = null;
        bit second = 0;
        bit data_message;
        if (srsp_current != null) begin
          message = srsp_current;
          second = 1;
          srsp_current = null;
        end else begin
          if (knobs.early_srsp_pct > 0 && srsp_credits > 0 && chance(knobs.early_srsp_pct))
            message = stray_message(snoop_now, snp_credits_at_l2 > 0);
          if (message == null && srsp_queue.size() > 0 && srsp_credits > 0 && chance(knobs.srsp_pct))
            message = srsp_queue.pop_front();
          if (message != null) begin
            srsp_credits--;
            if (message.opcode inside {CL2_SRSP_INV_DATA, CL2_SRSP_SHARED_DATA, CL2_SRSP_WRITEBACK})
              srsp_current = message;
            if (message.opcode inside {CL2_SRSP_INV, CL2_SRSP_SHARED, CL2_SRSP_INV_DATA, CL2_SRSP_SHARED_DATA})
              model.port_response(id, message.answer, message.opcode, message.line, message.stag, message.data);
          end
        end
        if (message != null) begin
          data_message = message.opcode inside {CL2_SRSP_INV_DATA, CL2_SRSP_SHARED_DATA, CL2_SRSP_WRITEBACK};
          vif.srsp_valid = 1;
          vif.srsp_opcode = message.opcode;
          vif.srsp_addr = message.line;
          vif.srsp_stag = message.stag;
          vif.srsp_txn = message.txn;
          vif.srsp_last = second || !data_message;
          vif.srsp_data = second ? message.data[511:256] : message.data[255:0];
        end
      end

      // ACK
      if (acks.size() > 0 && acks[0].due <= cycle && ack_credits > 0) begin
        cl2_ack ack = acks.pop_front();
        vif.ack_valid = 1;
        vif.ack_ctag = ack.ctag;
        ack_credits--;
        model.comp_ack(id, ack.line);
        busy.delete(ack.line);
      end
    endfunction

    // SAMPLE
    function void sample(longint now);
      bit linked = vif.link_core_ready && vif.link_l2_ready;
      cycle = now;

      // Credits from the L2 flow only while both levels are high
      if (vif.req_credit || vif.srsp_credit || vif.ack_credit) begin
        if (!vif.link_core_ready) fail("credit returned while the core link level is low");
      end
      if (vif.req_credit || vif.srsp_credit || vif.ack_credit)
        note($sformatf("credits in req=%0d srsp=%0d ack=%0d", vif.req_credit, vif.srsp_credit, vif.ack_credit));
      if (vif.rsp_valid)
        note($sformatf("RSP %s status %0d txn %0d ctag %h half %0d last %0d", cl2_ref_model::rsp_name(vif.rsp_opcode),
                       vif.rsp_status, vif.rsp_txn, vif.rsp_ctag, vif.rsp_half, vif.rsp_last));
      if (vif.snp_valid) note($sformatf("SNP %0d %h stag %h", vif.snp_opcode, vif.snp_addr, vif.snp_stag));
      if (vif.req_valid)
        note($sformatf("REQ %s %h txn %0d", cl2_ref_model::req_name(vif.req_opcode), vif.req_addr, vif.req_txn));
      if (vif.srsp_valid)
        note($sformatf("SRSP op %0d %h stag %h txn %0d last %0d", vif.srsp_opcode, vif.srsp_addr, vif.srsp_stag,
                       vif.srsp_txn, vif.srsp_last));
      if (vif.ack_valid) note($sformatf("ACK ctag %h", vif.ack_ctag));
      if (vif.req_credit) begin
        if (first_req_credit_cycle < 0) first_req_credit_cycle = cycle;
        req_credits++;
        if (req_credits > CL2_REQ_CREDITS) fail("more than three REQ credits");
      end
      if (vif.srsp_credit) begin
        srsp_credits++;
        if (srsp_credits > CL2_SRSP_CREDITS) fail("more than two SRSP credits");
      end
      if (vif.ack_credit) begin
        ack_credits++;
        if (ack_credits > CL2_ACK_CREDITS) fail("more than four ACK credits");
      end

      // SNP
      if (vif.snp_valid) begin
        cl2_snoop snoop = new();
        snoop.opcode = vif.snp_opcode;
        snoop.line = vif.snp_addr;
        snoop.stag = vif.snp_stag;
        if (knobs.slow_cores[id]) snoop.due = cycle + 1 + $urandom_range(knobs.slow_snoop_max, knobs.slow_snoop_min);
        else snoop.due = cycle + 1 + $urandom_range(knobs.snoop_delay);
        if (snp_credits_at_l2 == 0) fail("snoop without a credit");
        else snp_credits_at_l2--;
        if (busy.exists(snoop.line) && rsp_current != null && rsp_current.txn == busy[snoop.line].req.txn)
          fail($sformatf("snoop %h during the beats of its grant", snoop.line));
        foreach (snoops[i])
          if (snoops[i].line == snoop.line) fail($sformatf("second snoop %h before the first was answered", snoop.line));
        model.snoop(id, snoop.opcode, snoop.line);
        begin
          cl2_seen_snoop seen = new(id, snoop.line, snoop.stag, cycle);
          if (board != null) board.add(seen);
          own_snoops.push_back(seen);
          if (own_snoops.size() > 16) void'(own_snoops.pop_front());
        end
        if (model.port_snoop(id, snoop.opcode, snoop.line, snoop.stag)) take_stray_answer(snoop);
        else snoops.push_back(snoop);
      end

      // RSP
      if (vif.rsp_valid) take_rsp_beat();
      else if (rsp_current != null) fail("data message beats not on consecutive cycles");

      // Link
      if (was_linked && !vif.link_l2_ready) drop_all();
      was_linked = linked;
      link_up = linked;
    endfunction
  endclass

endpackage
