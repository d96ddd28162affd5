module ref_amo_tb;

  import cl2_ref_pkg::*;

  `include "cl2_defs.vh"

  // LEGAL L2
  // Serves AMOs, ReadUniques, stores, releases and victim writes of a few
  // lines in some legal order and delivers the answers late and out of
  // order, as the ports would show them. The model must accept every such
  // history. A fault knob breaks one answer, which the model must catch.
  typedef enum {
    FAULT_NONE,
    FAULT_OLD_VALUE,  // an AmoResult with one bit of its old value wrong
    FAULT_GRANT_DATA,  // a grant missing the effect of an AMO already done
    FAULT_ORDER,  // two AMOs done out of REQ order with the model in order mode
    FAULT_KEPT_COPY,  // an AMO done while an L1 keeps its copy
    FAULT_LOST_WRITE,  // an AMO answered OKAY whose write is lost
    FAULT_SIGN,  // a 32-bit old value not sign-extended
    FAULT_IO_LOST,  // an I/O write answered OKAY that wrote nothing
    FAULT_IO_READ,  // an I/O read with one bit wrong
    FAULT_IO_ORDER  // two I/O writes of one AWID to one word done out of order
  } fault_t;

  // One line of an I/O burst
  class io_op;
    bit write;
    line_t line;
    line_data_t data;
    bit [63:0] strobes;
    bit [5:0] id;
    int burst;
    longint ar_cycle;
    longint due;
    line_data_t value;
  endclass

  class pending_op;
    cl2_request req;
    longint due;
    bit [1:0] status;
    word_t old;
    line_data_t data;
  endclass

  class legal_l2;
    cl2_ref_model model;
    line_t lines[$];
    longint cycle;
    fault_t fault;
    bit fault_done;
    bit in_order;
    int misaligned_pct = 3;
    int unknown_pct = 2;
    int fill_error_pct = 0;
    bit with_io;
    io_op io_queue[line_t][$];  // arrived, not yet done
    io_op io_answers[$];
    int io_reads_open[line_t];
    int done_io_writes;
    int done_io_reads;

    line_data_t value[line_t];  // the L2 copy, or memory when absent
    bit present[line_t];
    int holder[line_t];  // core holding the line E or M, -1 for none
    bit modified[line_t];
    longint held_since[line_t];  // delivery of the holder's grant
    line_data_t l1_data[line_t];
    cl2_request queue[line_t][$];  // arrived, not yet done
    pending_op answers[$];
    bit busy[CL2_NCORE];  // one request or release per core
    int next_txn[CL2_NCORE];
    longint serial;
    int done_amos;
    int done_reads;
    int victim_writes;
    int stores;

    function new(cl2_ref_model model, int count);
      this.model = model;
      for (int i = 0; i < count; i++) begin
        line_t la = model.geom.line_of(0, i % model.geom.sets, longint'(100 + i));
        lines.push_back(la);
        value[la] = model.memory_value(la);
        present[la] = 0;
        holder[la] = -1;
        modified[la] = 0;
      end
    endfunction

    function bit chance(int pct);
      return $urandom_range(99) < pct;
    endfunction

    function bit [5:0] txn(int core);
      next_txn[core] = (next_txn[core] + 1) % 32;
      return 6'(next_txn[core]);
    endfunction

    // REQUESTS
    function void issue(int core, line_t la, bit [1:0] opcode);
      cl2_request req = new();
      req.core = core;
      req.opcode = opcode;
      req.line = la;
      req.txn = txn(core);
      if (opcode == CL2_REQ_AMO) begin
        req.amo_op = 4'($urandom_range(8));
        req.amo_size = 1'($urandom_range(1));
        req.amo_data = {$urandom(), $urandom()};
        req.amo_offset = 6'($urandom_range(7) * 8 + (req.amo_size ? 0 : 4 * $urandom_range(1)));
        if (chance(misaligned_pct)) req.amo_offset[0] = 1;
        if (chance(unknown_pct)) req.amo_op = 4'($urandom_range(15, 9));
        req.amo_offset_set = 1;
      end
      busy[core] = 1;
      model.tick(cycle);
      model.request(req);
      queue[la].push_back(req);
    endfunction

    function void answer(cl2_request req, bit [1:0] status, word_t old, line_data_t data);
      pending_op entry = new();
      entry.req = req;
      entry.status = status;
      entry.old = old;
      entry.data = data;
      entry.due = cycle + $urandom_range(12);
      answers.push_back(entry);
    endfunction

    // Invalidates the holder, as the bank's SnpInvalidate would
    function void snoop_holder(line_t la);
      int core = holder[la];
      if (core < 0) return;
      model.snoop(core, CL2_SNP_INVALIDATE, la);
      if (modified[la]) value[la] = l1_data[la];
      model.snoop_response(core, modified[la] ? CL2_SRSP_INV_DATA : CL2_SRSP_INV, la, l1_data[la]);
      holder[la] = -1;
      modified[la] = 0;
    endfunction

    // A request whose grant to its holder is not yet delivered blocks
    // snoops to that core, so nothing else on the line can be done yet.
    function bit grant_in_flight(line_t la);
      foreach (answers[i]) if (answers[i].req.line == la && answers[i].req.opcode != CL2_REQ_AMO) return 1;
      return 0;
    endfunction

    function void perform(line_t la, int index);
      cl2_request req = queue[la][index];
      queue[la].delete(index);
      if (req.opcode == CL2_REQ_AMO) begin
        word_t old;
        bit [1:0] status = CL2_STATUS_OKAY;
        if (req.amo_op > CL2_AMO_MAXU) status = CL2_STATUS_UNSUPP;
        else if (cl2_ref_model::amo_misaligned(req)) status = CL2_STATUS_BUS_ERR;
        if (status == CL2_STATUS_OKAY) begin
          int w = req.amo_offset[5:3];
          word_t after;
          if (fault == FAULT_KEPT_COPY && !fault_done && holder[la] >= 0 && holder[la] != req.core &&
              held_since[la] < req.cycle)
            fault_done = 1;
          else snoop_holder(la);
          if (!present[la] && chance(fill_error_pct)) begin
            model.fill_error(la);
            answer(req, CL2_STATUS_BUS_ERR, 0, 0);
            return;
          end
          present[la] = 1;
          after = cl2_ref_model::amo_apply(req.amo_op, req.amo_size, req.amo_offset[2], req.amo_data, value[la][w*64+:64],
                                           old);
          if (fault == FAULT_LOST_WRITE && !fault_done && after != value[la][w*64+:64]) fault_done = 1;
          else value[la][w*64+:64] = after;
          if (fault == FAULT_SIGN && !fault_done && !req.amo_size && old[31]) begin
            old[63:32] = 0;
            fault_done = 1;
          end
          done_amos++;
        end
        answer(req, status, old, 0);
        // The copy that was kept must not move before the answer is seen
        if (fault == FAULT_KEPT_COPY && fault_done && answers[$].req == req) begin
          pending_op entry = answers.pop_back();
          deliver(entry);
        end
      end else begin
        snoop_holder(la);
        present[la] = 1;
        holder[la] = req.core;
        answer(req, CL2_STATUS_OKAY, 0, value[la]);
        done_reads++;
      end
    endfunction

    // DELIVERY
    function void deliver(pending_op entry);
      cl2_response rsp = new();
      rsp.core = entry.req.core;
      rsp.txn = entry.req.txn;
      rsp.status = entry.status;
      rsp.first_half = 0;
      model.tick(cycle);
      if (entry.req.opcode == CL2_REQ_AMO) begin
        rsp.opcode = CL2_RSP_AMO_RESULT;
        rsp.data = line_data_t'(entry.old);
        if (fault == FAULT_OLD_VALUE && !fault_done && entry.status == CL2_STATUS_OKAY) begin
          rsp.data[$urandom_range(63)] ^= 1'b1;
          fault_done = 1;
        end
        void'(model.response(rsp));
      end else begin
        rsp.opcode = CL2_RSP_DATA_UNIQUE;
        rsp.data = entry.data;
        if (fault == FAULT_GRANT_DATA && !fault_done && model.amo_lines.exists(entry.req.line)) begin
          rsp.data ^= line_data_t'(1) << (64 * $urandom_range(7));
          fault_done = 1;
        end
        void'(model.response(rsp));
        model.comp_ack(entry.req.core, entry.req.line);
        l1_data[entry.req.line] = entry.data;
        modified[entry.req.line] = 0;
        held_since[entry.req.line] = cycle;
      end
      busy[entry.req.core] = 0;
    endfunction

    // I/O
    function void io_issue(line_t la);
      io_op op = new();
      op.write = chance(50);
      op.line = la;
      op.id = 6'($urandom_range(1));
      if (op.write) begin
        for (int w = 0; w < 8; w++) op.data[w*64+:64] = {$urandom(), $urandom()};
        op.strobes = chance(30) ? '1 : {$urandom(), $urandom()};
        op.burst = model.io_write_begin();
        model.io_write_line(op.burst, op.id, la, op.data, op.strobes);
      end else begin
        op.ar_cycle = cycle;
        io_reads_open[la]++;
        model.io_record(la);
      end
      io_queue[la].push_back(op);
    endfunction

    // Writes of one AWID are done in order, anything else in any order
    function int io_pick(line_t la);
      int index = $urandom_range(io_queue[la].size() - 1);
      io_op op = io_queue[la][index];
      if (op.write)
        for (int i = 0; i < index; i++)
          if (io_queue[la][i].write && io_queue[la][i].id == op.id) return i;
      return index;
    endfunction

    function void io_perform(line_t la, int index);
      io_op op = io_queue[la][index];
      io_queue[la].delete(index);
      snoop_holder(la);
      present[la] = 1;
      if (op.write) begin
        if (fault == FAULT_IO_LOST && !fault_done && (value[la] & strobe_mask(op.strobes)) != (op.data & strobe_mask(op.strobes)))
          fault_done = 1;
        else begin
          for (int b = 0; b < 64; b++) if (op.strobes[b]) value[la][8*b+:8] = op.data[8*b+:8];
        end
        done_io_writes++;
      end else begin
        op.value = value[la];
        done_io_reads++;
      end
      op.due = cycle + $urandom_range(12);
      io_answers.push_back(op);
    endfunction

    static function line_data_t strobe_mask(bit [63:0] strobes);
      line_data_t mask = 0;
      for (int b = 0; b < 64; b++) if (strobes[b]) mask[8*b+:8] = 8'hFF;
      return mask;
    endfunction

    function void io_deliver(io_op op);
      model.tick(cycle);
      if (op.write) model.io_write_done(op.burst, 1, $sformatf("I/O write burst %0d", op.burst));
      else begin
        for (int w = 0; w < 8; w++) begin
          bit [7:0] bytes = 8'($urandom_range(255, 1));
          word_t data = op.value[w*64+:64];
          if (fault == FAULT_IO_READ && !fault_done) begin
            data[8 * $clog2(bytes & -bytes)] ^= 1'b1;
            fault_done = 1;
          end
          model.io_read_word(op.line, w, bytes, data, op.ar_cycle, "I/O read");
        end
        if (--io_reads_open[op.line] == 0) begin
          io_reads_open.delete(op.line);
          model.io_versions.delete(op.line);
        end
      end
    endfunction

    function void io_record_all();
      foreach (io_reads_open[la]) model.io_record(la);
    endfunction

    // ONE CYCLE
    function void step();
      cycle++;
      model.tick(cycle);
      io_record_all();

      // New requests
      for (int core = 0; core < CL2_NCORE; core++) begin
        line_t la = lines[$urandom_range(lines.size() - 1)];
        if (busy[core] || !chance(8)) continue;
        if (holder[la] == core) begin
          // Stores, a release, or an AMO to the line the core holds
          if (chance(50)) begin
            word_t stored = cl2_ref_model::store_value(core, ++serial);
            int w = $urandom_range(7);
            model.store(core, la, w, stored);
            l1_data[la][w*64+:64] = stored;
            modified[la] = 1;
            stores++;
          end else if (chance(50) && !grant_in_flight(la)) begin
            bit [5:0] id = txn(core);
            cl2_response ack = new();
            model.release_line(core, modified[la], la, id, l1_data[la]);
            if (modified[la]) value[la] = l1_data[la];
            holder[la] = -1;
            modified[la] = 0;
            ack.core = core;
            ack.opcode = CL2_RSP_WB_ACK;
            ack.txn = id;
            ack.status = CL2_STATUS_OKAY;
            void'(model.response(ack));
          end else issue(core, la, CL2_REQ_AMO);
        end else if (holder[la] != core) issue(core, la, chance(60) ? CL2_REQ_AMO : CL2_REQ_READ_UNIQUE);
      end

      io_record_all();

      // Work on each line
      foreach (lines[i]) begin
        line_t la = lines[i];
        if (with_io && chance(4) && io_queue[la].size() < 6) io_issue(la);
        if (io_queue[la].size() > 0 && !grant_in_flight(la) && chance(30)) begin
          int index = io_pick(la);
          if (fault == FAULT_IO_ORDER && !fault_done && io_queue[la][index].write)
            for (int j = index + 1; j < io_queue[la].size(); j++)
              if (io_queue[la][j].write && io_queue[la][j].id == io_queue[la][index].id &&
                  (io_queue[la][j].strobes & io_queue[la][index].strobes) != 0) begin
                index = j;
                fault_done = 1;
                break;
              end
          io_perform(la, index);
        end else if (queue[la].size() > 0 && !grant_in_flight(la) && chance(40)) begin
          int index = 0;
          if (!in_order) index = $urandom_range(queue[la].size() - 1);
          if (fault == FAULT_ORDER && !fault_done && queue[la].size() > 1 && queue[la][0].opcode == CL2_REQ_AMO &&
              queue[la][1].opcode == CL2_REQ_AMO && queue[la][0].amo_op <= CL2_AMO_MAXU &&
              queue[la][1].amo_op <= CL2_AMO_MAXU && !cl2_ref_model::amo_misaligned(queue[la][0]) &&
              !cl2_ref_model::amo_misaligned(queue[la][1]) && queue[la][0].amo_offset[5:3] == queue[la][1].amo_offset[5:3]) begin
            queue[la][0].amo_op = CL2_AMO_ADD;
            queue[la][1].amo_op = CL2_AMO_ADD;
            queue[la][0].amo_data = 64'h0000_0001_0000_0001;
            queue[la][1].amo_data = 64'h0000_0100_0000_0100;
            index = 1;
            fault_done = 1;
          end
          perform(la, index);
        end else if (queue[la].size() == 0 && io_queue[la].size() == 0 && holder[la] < 0 && present[la] &&
                     !grant_in_flight(la) && chance(3)) begin
          // Victim write of a line no L1 holds
          model.mem_write_address(la);
          model.mem_write(la, value[la]);
          model.mem_write_response(la);
          present[la] = 0;
          victim_writes++;
        end
      end

      // Answers in any order once due
      for (int i = 0; i < answers.size(); i++)
        if (answers[i].due <= cycle && chance(50)) begin
          pending_op entry = answers[i];
          answers.delete(i);
          deliver(entry);
          i--;
        end
      for (int i = 0; i < io_answers.size(); i++)
        if (io_answers[i].due <= cycle && chance(50)) begin
          io_op op = io_answers[i];
          io_answers.delete(i);
          io_deliver(op);
          i--;
        end
      io_record_all();
    endfunction

    function void drain();
      int guard = 0;
      while ((answers.size() > 0 || io_answers.size() > 0 || queue_count() > 0) && guard < 100000) begin
        cycle++;
        model.tick(cycle);
        foreach (lines[i]) begin
          while (io_queue[lines[i]].size() > 0 && !grant_in_flight(lines[i])) io_perform(lines[i], 0);
          if (queue[lines[i]].size() > 0 && !grant_in_flight(lines[i])) perform(lines[i], 0);
        end
        while (answers.size() > 0) begin
          pending_op entry = answers.pop_front();
          deliver(entry);
        end
        while (io_answers.size() > 0) io_deliver(io_answers.pop_front());
        guard++;
      end
      // Every line read once more, through a grant to a core that then lets it go
      foreach (lines[i]) begin
        line_t la = lines[i];
        int core = i % CL2_NCORE;
        if (holder[la] >= 0) snoop_holder(la);
        issue(core, la, CL2_REQ_READ_UNIQUE);
        perform(la, queue[la].size() - 1);
        deliver(answers.pop_front());
        snoop_holder(la);
      end
    endfunction

    function int queue_count();
      int count = 0;
      foreach (lines[i]) count += queue[lines[i]].size() + io_queue[lines[i]].size();
      return count;
    endfunction
  endclass

  // TEST
  bit passed = 0;

  initial begin
    cl2_geometry geom = new(1, 4);
    cl2_ref_model model = new(geom);
    legal_l2 l2;
    string name;
    int seed;
    int steps = 20000;
    fault_t fault = FAULT_NONE;

    if (!$value$plusargs("test=%s", name)) name = "legal";
    if ($value$plusargs("verilator+seed+%d", seed)) void'($urandom(seed));
    void'($value$plusargs("steps=%d", steps));
    case (name)
      "legal", "in_order": fault = FAULT_NONE;
      "old_value": fault = FAULT_OLD_VALUE;
      "grant_data": fault = FAULT_GRANT_DATA;
      "order": fault = FAULT_ORDER;
      "kept_copy": fault = FAULT_KEPT_COPY;
      "lost_write": fault = FAULT_LOST_WRITE;
      "sign": fault = FAULT_SIGN;
      "io": fault = FAULT_NONE;
      "io_lost": fault = FAULT_IO_LOST;
      "io_read": fault = FAULT_IO_READ;
      "io_order": fault = FAULT_IO_ORDER;
      default: $fatal(1, "unknown test %s", name);
    endcase
    model.amo_checks = 1;
    model.amo_unit = 1;
    model.amo_in_order = (name == "in_order" || name == "order");
    l2 = new(model, $test$plusargs("one_line") ? 1 : 3);
    l2.fault = fault;
    l2.in_order = model.amo_in_order;
    l2.fill_error_pct = (fault == FAULT_NONE) ? 5 : 0;
    l2.with_io = (name.substr(0, 1) == "io");

    for (int i = 0; i < steps && (fault == FAULT_NONE || model.errors == 0); i++) begin
      l2.step();
      if (fault == FAULT_NONE && model.errors > 0) break;
    end
    if (fault == FAULT_NONE || model.errors == 0) begin
      l2.drain();
      model.final_check();
    end
    model.amo_report();
    $display("done: AMOs %0d, reads %0d, stores %0d, victim writes %0d, I/O writes %0d, I/O reads %0d, fault injected %0d, model errors %0d",
             l2.done_amos, l2.done_reads, l2.stores, l2.victim_writes, l2.done_io_writes, l2.done_io_reads, l2.fault_done,
             model.errors);
    model.io_report();

    if (fault == FAULT_NONE) begin
      if (model.errors > 0) $display("TEST FAILED: the model rejects a legal history: %s", model.first_error);
      else if (l2.done_amos < steps / 20 || model.stat_amo_okay < steps / 20)
        $display("TEST FAILED: only %0d AMOs done", l2.done_amos);
      else passed = 1;
    end else begin
      if (!l2.fault_done) $display("TEST FAILED: the fault was never injected");
      else if (model.errors == 0) $display("TEST FAILED: the model accepted a broken history");
      else passed = 1;
    end
    $finish;
  end

  final if (passed) $display("TEST PASSED");

endmodule
