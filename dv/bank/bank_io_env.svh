    // I/O PORT AND PREFETCHER
    // Operations of sources 8 and 9 go ahead of the cores' requests. I/O
    // responses are taken here and their slots handed back a cycle later.
    io_op io_q[$];
    io_op io_by_txn[int];
    io_op io_open;
    int io_slots_used;
    int io_free_owed;
    int stat_pf_issue;
    int stat_pf_useful;
    int stat_ar;
    int stat_io_done;
    int ar_of_line[line_t];

    function io_op io_request(bit [3:0] src, bit [2:0] opcode, line_t la, bit half, bit [5:0] txn);
      io_op op = new();
      op.src = src;
      op.opcode = opcode;
      op.line = la;
      op.half = half;
      op.txn = txn;
      op.t_create = now;
      if (src == CL2_SRC_IO) begin
        if (io_by_txn.exists(int'(txn))) fail($sformatf("I/O txn %0d reused while outstanding", txn));
        io_by_txn[int'(txn)] = op;
      end
      io_q.push_back(op);
      return op;
    endfunction

    function bit io_drive();
      io_op op;
      if (io_q.size() == 0 || !pins.src_ok[io_q[0].src]) return 0;
      op = io_q.pop_front();
      pins.req_valid = 1;
      pins.req_src = op.src;
      pins.req_opcode = op.opcode;
      pins.req_addr = {op.line, (op.opcode == CL2_BOP_IO_READ) ? op.half : 1'b0, 5'd0};
      pins.req_txn = op.txn;
      pins.req_wdata = op.wdata;
      pins.req_wstrb = op.wstrb;
      op.t_p0 = now + 1;
      if (op.src == CL2_SRC_PF) op.done = 1;
      log($sformatf("REQ  src %0d op %0d %h txn %0d", op.src, op.opcode, op.line, op.txn));
      return 1;
    endfunction

    function io_op io_lookup(bit [5:0] txn, string what);
      if (!io_by_txn.exists(int'(txn))) begin
        fail($sformatf("%s to the I/O port txn %0d matches no operation", what, txn));
        return null;
      end
      return io_by_txn[int'(txn)];
    endfunction

    function void io_answer(io_op op, bit [2:0] opcode, bit [1:0] status);
      if (op.responded) fail($sformatf("I/O txn %0d answered twice", op.txn));
      op.responded = 1;
      op.rsp_opcode = opcode;
      op.rsp_status = status;
      op.t_rsp = now;
      io_slots_used++;
      if (io_slots_used > IO_RSP_SLOTS)
        fail($sformatf("I/O port has %0d responses in its %0d slots", io_slots_used, IO_RSP_SLOTS));
    endfunction

    function void io_finish(io_op op);
      op.done = 1;
      io_by_txn.delete(int'(op.txn));
      io_free_owed++;
      log($sformatf("IO   txn %0d %h answered %s status %0d", op.txn, op.line, cl2_ref_model::rsp_name(op.rsp_opcode),
                    op.rsp_status));
    endfunction

    // Called first in every cycle. Consumed I/O beats are cleared from the
    // pins so that the core checks never see them.
    function void io_monitor();
      io_op op;
      if (pins.ar_valid && pins.ar_ready) begin
        stat_ar++;
        if (ar_of_line.exists(pins.ar_line)) ar_of_line[pins.ar_line]++;
        else ar_of_line[pins.ar_line] = 1;
      end
      if (pins.perf_event[CL2_PEV_PF_ISSUE]) stat_pf_issue++;
      if (pins.perf_event[CL2_PEV_PF_USEFUL]) stat_pf_useful++;

      // data port
      if (io_open != null) begin
        if (!pins.rspd_valid) fail("second beat of an I/O data response missing");
        else begin
          if (pins.rspd_dest != CL2_SRC_IO || pins.rspd_opcode != CL2_RSP_IO_DATA || pins.rspd_txn != io_open.txn ||
              pins.rspd_status != io_open.rsp_status)
            fail("second I/O data beat header differs from the first");
          if (pins.rspd_half == io_open.first_half) fail("second I/O data beat repeats the first half");
          if (!pins.rspd_last) fail("second I/O data beat without last");
          io_open.data[pins.rspd_half*CL2_BEAT_W+:CL2_BEAT_W] = pins.rspd_data;
          io_finish(io_open);
        end
        io_open = null;
        pins.rspd_valid = 0;
      end else if (pins.rspd_valid && pins.rspd_dest >= CL2_SRC_IO) begin
        if (pins.rspd_dest != CL2_SRC_IO) fail($sformatf("data response to source %0d", pins.rspd_dest));
        else if (pins.rspd_opcode != CL2_RSP_IO_DATA) fail($sformatf("opcode %0d to the I/O port on the data port",
                                                                    pins.rspd_opcode));
        else begin
          op = io_lookup(pins.rspd_txn, "IoData");
          if (op != null) begin
            io_answer(op, pins.rspd_opcode, pins.rspd_status);
            if (op.opcode != CL2_BOP_IO_READ) fail($sformatf("IoData answers I/O opcode %0d", op.opcode));
            if (pins.rspd_last) fail("first I/O data beat has last set");
            if (pins.rspd_ctag != 0) fail("I/O data response with a completion tag");
            if (pins.rspd_half != op.half)
              fail($sformatf("I/O read %h: first beat carries half %0d, critical half is %0d", op.line, pins.rspd_half,
                             op.half));
            op.first_half = pins.rspd_half;
            op.data[pins.rspd_half*CL2_BEAT_W+:CL2_BEAT_W] = pins.rspd_data;
            io_open = op;
          end
        end
        pins.rspd_valid = 0;
      end

      // control port
      if (pins.rspc_valid && pins.rspc_dest >= CL2_SRC_IO) begin
        if (pins.rspc_dest != CL2_SRC_IO) fail($sformatf("control response to source %0d", pins.rspc_dest));
        else if (pins.rspc_opcode != CL2_RSP_IO_DONE) fail($sformatf("opcode %0d to the I/O port on the control port",
                                                                    pins.rspc_opcode));
        else begin
          op = io_lookup(pins.rspc_txn, "IoDone");
          if (op != null) begin
            io_answer(op, pins.rspc_opcode, pins.rspc_status);
            if (op.opcode == CL2_BOP_IO_READ) fail("IoDone answers an I/O read");
            stat_io_done++;
            io_finish(op);
          end
        end
        pins.rspc_valid = 0;
      end
    endfunction

    // after the response slots of the cores are handed back
    function void io_deliver();
      if (io_free_owed == 0) return;
      io_free_owed--;
      io_slots_used--;
      pins.rsp_free[CL2_SRC_IO] = 1;
    endfunction

    function bit io_quiet();
      return io_q.size() == 0 && io_by_txn.size() == 0 && io_open == null && io_free_owed == 0;
    endfunction
