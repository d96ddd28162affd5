package io_port_tb_pkg;

  typedef bit [37:0] line_t;
  typedef bit [511:0] line_data_t;

  localparam bit [2:0] BOP_IO_READ = 3'd4;
  localparam bit [2:0] BOP_IO_WRITE = 3'd5;
  localparam bit [2:0] BOP_IO_MERGE = 3'd6;
  localparam bit [2:0] RSP_IO_DATA = 3'd5;
  localparam bit [2:0] RSP_IO_DONE = 3'd6;
  localparam bit [1:0] STATUS_OKAY = 2'd0;
  localparam bit [1:0] STATUS_BUS_ERR = 2'd1;
  localparam bit [1:0] STATUS_ECC_ERR = 2'd2;
  localparam bit [1:0] STATUS_DEC_ERR = 2'd3;
  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;
  localparam bit [1:0] BURST_FIXED = 2'd0;
  localparam bit [1:0] BURST_INCR = 2'd1;
  localparam bit [1:0] BURST_WRAP = 2'd2;
  localparam int IDS = 64;
  localparam int RSP_SLOTS = 2;

  bit test_passed;  // printed by the testbench after the simulator's $finish message

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic bit [1:0] resp_of(bit [1:0] status);
    case (status)
      STATUS_OKAY: return RESP_OKAY;
      STATUS_DEC_ERR: return RESP_DECERR;
      default: return RESP_SLVERR;
    endcase
  endfunction

  // DECERR over SLVERR over OKAY
  function automatic bit [1:0] worst(bit [1:0] a, bit [1:0] b);
    if (a == RESP_DECERR || b == RESP_DECERR) return RESP_DECERR;
    if (a == RESP_SLVERR || b == RESP_SLVERR) return RESP_SLVERR;
    return RESP_OKAY;
  endfunction

  function automatic bit [31:0] mix(bit [31:0] x);
    x = x ^ (x >> 16);
    x = x * 32'h7feb352d;
    x = x ^ (x >> 15);
    x = x * 32'h846ca68b;
    return x ^ (x >> 16);
  endfunction

  // MEMORY
  // Byte contents of every line the banks hold. Lines never written read a
  // pattern made from their address.
  class io_memory;
    line_data_t lines[line_t];

    function line_data_t read(line_t line);
      if (!lines.exists(line)) begin
        line_data_t data;
        for (int w = 0; w < 16; w++)
        data[w*32+:32] = mix(line[31:0] ^ {line[37:32], 26'd0} ^ (w << 8));
        lines[line] = data;
      end
      return lines[line];
    endfunction

    function void write(line_t line, bit [63:0] strb, line_data_t data);
      line_data_t value = read(line);
      for (int i = 0; i < 64; i++) if (strb[i]) value[i*8+:8] = data[i*8+:8];
      lines[line] = value;
    endfunction

  endclass

  typedef class io_burst;

  // EXPECTED LINE OPERATION
  class io_op;
    io_burst burst;
    line_t line;
    bit crit;
    bit [63:0] strb;
    line_data_t data;
    bit used;  // seen at a bank
    bit done;  // answered by the bank
    bit [1:0] status;  // given by the bank
  endclass

  // BURST
  // Beat addresses, lanes and line operations follow the AXI4 rules and the
  // splitting rules of the interface document, computed here on their own.
  class io_burst;
    bit write;
    bit [5:0] id;
    bit [43:0] addr;
    bit [7:0] len;
    bit [2:0] size;
    bit [1:0] kind;
    bit lock;
    bit [3:0] cache;
    bit [2:0] prot;
    bit err;
    int seq;
    bit accepted;
    longint offered = -1;  // first cycle of AxVALID
    longint first_beat = -1;
    int beats_done;
    bit [43:0] beat_addr[$];
    int beat_lo[$];
    int beat_hi[$];
    int beat_op[$];
    bit [255:0] wdata[$];
    bit [31:0] wstrb[$];
    io_op ops[$];
    bit lines[line_t];

    function int beats();
      return int'(len) + 1;
    endfunction

    function void plan();
      int bytes = 1 << size;
      int total = bytes * beats();
      bit [43:0] next;
      bit [43:0] aligned;
      bit [43:0] wrap_base;

      err = kind == BURST_FIXED || kind == 2'd3 || size > 5;
      if (kind == BURST_WRAP && (!(beats() inside {2, 4, 8, 16}) || addr % bytes != 0)) err = 1;
      if (kind == BURST_INCR && (addr >> 12) != ((addr / bytes * bytes + total - 1) >> 12)) err = 1;
      beat_addr.delete();
      beat_lo.delete();
      beat_hi.delete();
      beat_op.delete();
      ops.delete();
      lines.delete();
      if (err) return;

      wrap_base = addr / total * total;
      next = addr;
      for (int k = 0; k < beats(); k++) begin
        aligned = next / bytes * bytes;
        beat_addr.push_back(next);
        beat_lo.push_back(int'(next % 32));
        beat_hi.push_back(int'(aligned % 32) + bytes - 1);
        next = aligned + bytes;
        if (kind == BURST_WRAP && next >= wrap_base + total) next = wrap_base;
      end

      // One operation per run of beats in one line
      for (int k = 0; k < beats(); k++) begin
        line_t line = line_t'(beat_addr[k] >> 6);
        if (k == 0 || line != line_t'(beat_addr[k-1] >> 6)) begin
          io_op op = new();
          op.burst = this;
          op.line  = line;
          op.crit  = beat_addr[k][5];
          ops.push_back(op);
        end
        beat_op.push_back(ops.size() - 1);
        lines[line] = 1;
      end
    endfunction

    // Write data, with full, partial or empty strobes inside the lanes of
    // every beat. Lines left without a strobe make no operation.
    function void make_data(int full_pct, int zero_pct, int stray_pct);
      io_op kept[$];
      int renumber[$];

      wdata.delete();
      wstrb.delete();
      for (int k = 0; k < beats(); k++) begin
        bit [31:0] lanes = '0;
        bit [31:0] strb;
        int pick = $urandom_range(99, 0);
        if (err) lanes = '1;
        else for (int i = beat_lo[k]; i <= beat_hi[k]; i++) lanes[i] = 1;
        if (pick < full_pct) strb = lanes;
        else if (pick < full_pct + zero_pct) strb = '0;
        else strb = $urandom() & lanes;
        // Strobes outside the lanes break the AXI rules and must be ignored
        if (chance(stray_pct)) strb = strb | ($urandom() & ~lanes);
        wdata.push_back({8{$urandom()}});
        wstrb.push_back(strb);
      end
      if (err) return;

      for (int k = 0; k < beats(); k++) begin
        io_op op = ops[beat_op[k]];
        int   half = int'(beat_addr[k][5]);
        for (int i = beat_lo[k]; i <= beat_hi[k]; i++) begin
          if (wstrb[k][i]) begin
            op.strb[half*32+i] = 1;
            op.data[(half*32+i)*8+:8] = wdata[k][i*8+:8];
          end
        end
      end
      foreach (ops[j]) begin
        renumber.push_back(ops[j].strb != 0 ? kept.size() : -1);
        if (ops[j].strb != 0) kept.push_back(ops[j]);
      end
      foreach (beat_op[k]) beat_op[k] = renumber[beat_op[k]];
      ops = kept;
    endfunction

    function bit all_done();
      foreach (ops[j]) if (!ops[j].used || !ops[j].done) return 0;
      return 1;
    endfunction

    function string describe();
      string kind_name = write ? "write" : "read";
      return $sformatf(
          "%s seq %0d id %0d addr %h len %0d size %0d burst %0d",
          kind_name,
          seq,
          id,
          addr,
          len,
          size,
          kind
      );
    endfunction
  endclass

  // SCOREBOARD
  class io_scoreboard;
    io_memory mem;
    io_burst reads[$];  // made and not finished, in the order they were made
    io_burst writes[$];
    io_burst rd_queue[IDS][$];  // accepted, per ID in AR order
    io_burst wr_queue[IDS][$];  // accepted, per ID in AW order
    int seq;
    int errors;
    string first_error;
    longint cycle;

    // COVERAGE
    int reads_done;
    int writes_done;
    int read_ops;
    int full_ops;
    int merge_ops;
    int r_resp_seen[4];
    int b_resp_seen[4];
    int err_reads;
    int err_writes;
    int ordered_writes;  // write operations that had an older burst of their ID
    int writes_behind;  // writes accepted while an older write of their ID was not complete
    int interleaves;  // R beats of a burst following a beat of another burst
    int lock_bursts;
    int last_r_burst = -1;

    function new(io_memory mem);
      this.mem = mem;
    endfunction

    function void error(string message);
      errors++;
      if (errors == 1) first_error = $sformatf("cycle %0d: %s", cycle, message);
      $display("ERROR cycle %0d: %s", cycle, message);
    endfunction

    function void clear();
      reads.delete();
      writes.delete();
      foreach (rd_queue[i]) rd_queue[i].delete();
      foreach (wr_queue[i]) wr_queue[i].delete();
      last_r_burst = -1;
    endfunction

    function bit idle();
      return reads.size() == 0 && writes.size() == 0;
    endfunction

    // A read may not share a line with a write in flight, and writes of
    // different IDs may not share a line, so every outcome is defined.
    // Writes of one ID may.
    function bit conflicts(io_burst burst);
      foreach (burst.lines[line]) begin
        if (burst.write) begin
          foreach (reads[i]) if (reads[i].lines.exists(line)) return 1;
          foreach (writes[i])
          if (writes[i].id != burst.id && writes[i].lines.exists(line)) return 1;
        end else begin
          foreach (writes[i]) if (writes[i].lines.exists(line)) return 1;
        end
      end
      return 0;
    endfunction

    function void made(io_burst burst);
      burst.seq = seq++;
      if (burst.write) writes.push_back(burst);
      else reads.push_back(burst);
    endfunction

    function void accepted(io_burst burst);
      burst.accepted = 1;
      if (burst.lock) lock_bursts++;
      if (burst.write) begin
        io_burst same_id[$] = wr_queue[burst.id];
        foreach (same_id[i])
        if (!same_id[i].all_done() || same_id[i].beats_done != same_id[i].beats()) begin
          writes_behind++;
          break;
        end
        wr_queue[burst.id].push_back(burst);
        if (burst.err) err_writes++;
      end else begin
        rd_queue[burst.id].push_back(burst);
        if (burst.err) err_reads++;
      end
    endfunction

    // OPERATIONS AT THE BANKS
    function io_op read_op(int bank, bit [43:0] addr);
      line_t line = line_t'(addr >> 6);
      if (addr[4:0] != 0)
        error($sformatf("bank %0d: IO_READ address %h has low bits set", bank, addr));
      foreach (reads[i]) begin
        if (!reads[i].accepted) continue;
        foreach (reads[i].ops[j]) begin
          io_op op = reads[i].ops[j];
          if (!op.used && op.line == line && op.crit == addr[5]) begin
            op.used = 1;
            read_ops++;
            return op;
          end
        end
      end
      error(
          $sformatf(
          "bank %0d: IO_READ of line %h half %0d that no accepted read expects", bank, line, addr[5]
          ));
      return null;
    endfunction

    function io_op write_op(int bank, bit [2:0] opcode, bit [43:0] addr, bit [63:0] strb,
                            line_data_t data);
      line_t line = line_t'(addr >> 6);
      io_burst same_id[$];
      if (addr[5:0] != 0)
        error($sformatf("bank %0d: write address %h not line aligned", bank, addr));
      foreach (writes[i]) begin
        if (!writes[i].accepted) continue;
        foreach (writes[i].ops[j]) begin
          io_op op = writes[i].ops[j];
          bit   match = !op.used && op.line == line && op.strb == strb;
          for (int b = 0; b < 64 && match; b++)
          if (strb[b] && op.data[b*8+:8] != data[b*8+:8]) match = 0;
          if (match) begin
            io_burst burst = writes[i];
            op.used = 1;
            if (opcode != (strb == '1 ? BOP_IO_WRITE : BOP_IO_MERGE))
              error($sformatf(
                    "bank %0d: opcode %0d for line %h with strobes %h of %s",
                    bank,
                    opcode,
                    line,
                    strb,
                    burst.describe()
                    ));
            if (strb == '1) full_ops++;
            else merge_ops++;
            // Every older write of the ID must have completed
            same_id = wr_queue[burst.id];
            foreach (same_id[k]) begin
              io_burst older = same_id[k];
              if (older == burst) break;
              ordered_writes++;
              if (older.beats_done != older.beats() || !older.all_done())
                error($sformatf(
                      "bank %0d: line %h of %s reached a bank before %s completed",
                      bank,
                      line,
                      burst.describe(),
                      older.describe()
                      ));
            end
            return op;
          end
        end
      end
      error($sformatf(
            "bank %0d: write of line %h with strobes %h that no accepted write expects",
            bank,
            line,
            strb
            ));
      return null;
    endfunction

    // AXI RESPONSES
    function void r_beat(bit [5:0] id, bit [255:0] data, bit [1:0] resp, bit last);
      io_burst burst;
      int k;
      bit [1:0] expect_resp;
      if (rd_queue[id].size() == 0) begin
        error($sformatf("R beat with RID %0d and no read open on that ID", id));
        return;
      end
      burst = rd_queue[id][0];
      k = burst.beats_done;
      if (last_r_burst >= 0 && last_r_burst != burst.seq && k != 0) interleaves++;
      last_r_burst = burst.seq;
      if (last != (k == burst.beats() - 1))
        error($sformatf("RLAST %0d on beat %0d of %s", last, k, burst.describe()));
      if (burst.err) expect_resp = RESP_SLVERR;
      else begin
        io_op op = burst.ops[burst.beat_op[k]];
        expect_resp = resp_of(op.status);
        if (!op.used)
          error($sformatf(
                "R beat %0d of %s before its line was read from a bank", k, burst.describe()));
      end
      r_resp_seen[resp]++;
      if (resp != expect_resp)
        error($sformatf(
              "RRESP %0d, expected %0d, beat %0d of %s", resp, expect_resp, k, burst.describe()));
      else if (resp == RESP_OKAY) begin
        line_data_t value = mem.read(line_t'(burst.beat_addr[k] >> 6));
        int half = int'(burst.beat_addr[k][5]);
        for (int i = burst.beat_lo[k]; i <= burst.beat_hi[k]; i++) begin
          if (data[i*8+:8] != value[(half*32+i)*8+:8]) begin
            error($sformatf(
                  "R data byte %0d is %h, memory holds %h, beat %0d of %s",
                  i,
                  data[i*8+:8],
                  value[(half*32+i)*8+:8],
                  k,
                  burst.describe()
                  ));
            break;
          end
        end
      end
      burst.beats_done++;
      if (burst.beats_done == burst.beats()) begin
        void'(rd_queue[id].pop_front());
        foreach (reads[i])
        if (reads[i] == burst) begin
          reads.delete(i);
          break;
        end
        reads_done++;
      end
    endfunction

    function void b_resp(bit [5:0] id, bit [1:0] resp);
      io_burst burst;
      bit [1:0] expect_resp = RESP_OKAY;
      if (wr_queue[id].size() == 0) begin
        error($sformatf("B with BID %0d and no write open on that ID", id));
        return;
      end
      burst = wr_queue[id][0];
      if (burst.beats_done != burst.beats())
        error($sformatf("B before the last W beat of %s", burst.describe()));
      if (!burst.all_done())
        error($sformatf("B before every line of %s was done", burst.describe()));
      if (burst.err) expect_resp = RESP_SLVERR;
      foreach (burst.ops[j]) expect_resp = worst(expect_resp, resp_of(burst.ops[j].status));
      b_resp_seen[resp]++;
      if (resp != expect_resp)
        error($sformatf("BRESP %0d, expected %0d, %s", resp, expect_resp, burst.describe()));
      void'(wr_queue[id].pop_front());
      foreach (writes[i])
      if (writes[i] == burst) begin
        writes.delete(i);
        break;
      end
      writes_done++;
    endfunction

    function void check_end();
      foreach (rd_queue[i])
      if (rd_queue[i].size() != 0) error($sformatf("read on ID %0d never finished", i));
      foreach (wr_queue[i])
      if (wr_queue[i].size() != 0) error($sformatf("write on ID %0d never answered", i));
    endfunction
  endclass

  // AXI MASTER
  class io_master;
    virtual cl2_axi_if vif;
    io_scoreboard sb;
    longint cycle;

    // KNOBS
    int reads_total = 300;
    int writes_total = 300;
    int ids = 8;
    int issue_pct = 30;
    int valid_pct = 70;
    int rready_pct = 70;
    int bready_pct = 70;
    int w_lead = 1;  // W beats may go before their AW
    int max_len = 256;
    int same_id_pct = 30;
    int full_pct = 60;
    int zero_pct = 10;
    int stray_pct = 5;
    int fixed_pct = 5;
    int illegal_pct = 4;
    int wrap_pct = 20;
    int lock_pct = 10;
    int narrow_pct = 30;
    bit stream;  // sequential full-size INCR bursts, no errors
    int stream_beats = 64;
    bit stream_random;  // stream bursts start at random lines
    int stream_bank = -1;  // stream lines all in this bank
    int bank_bits;  // bank hash of the interface document
    int set_bits;
    bit [31:0] pages[$];

    // STATE
    int reads_made;
    int writes_made;
    io_burst ar_todo[$];
    io_burst aw_todo[$];
    io_burst w_todo[$];  // in AW order
    io_burst ar_cur;
    io_burst aw_cur;
    bit w_holding;
    int w_beat;
    bit [43:0] stream_addr[2];

    // MEASUREMENTS
    longint first_ar = -1;
    longint first_aw = -1;
    longint last_r = -1;
    longint first_r = -1;
    longint last_b = -1;
    int lines_read;
    int lines_written;
    int worst_read = -1;  // first ARVALID to first R beat
    io_burst worst_burst;
    longint read_latency_sum;
    int read_latency_count;

    function new(virtual cl2_axi_if vif, io_scoreboard sb);
      this.vif = vif;
      this.sb  = sb;
      for (int i = 0; i < 6; i++) pages.push_back($urandom());
      pages.push_back(pages[0] + 1);
      pages.push_back(pages[0] + 2);
      stream_addr[0] = {pages[0], 12'd0};
      stream_addr[1] = {pages[3], 12'd0};
    endfunction

    function void reset();
      ar_todo.delete();
      aw_todo.delete();
      w_todo.delete();
      ar_cur = null;
      aw_cur = null;
      w_holding = 0;
      w_beat = 0;
      vif.arvalid = 0;
      vif.awvalid = 0;
      vif.wvalid = 0;
      vif.rready = 0;
      vif.bready = 0;
    endfunction

    function bit idle();
      bit made_all = reads_made == reads_total && writes_made == writes_total;
      bit sent_all = ar_todo.size() == 0 && aw_todo.size() == 0 && w_todo.size() == 0;
      return made_all && sent_all && ar_cur == null && aw_cur == null && sb.idle();
    endfunction

    function io_burst random_burst(bit write);
      io_burst burst = new();
      int pick = $urandom_range(99, 0);
      int bytes;
      int room;
      burst.write = write;
      burst.id = 6'($urandom_range(ids - 1, 0));
      burst.lock = chance(lock_pct);
      burst.cache = 4'($urandom());
      burst.prot = 3'($urandom());
      burst.size = chance(narrow_pct) ? 3'($urandom_range(4, 0)) : 3'd5;
      burst.addr = {pages[$urandom_range(pages.size()-1, 0)], 12'($urandom())};
      if (pick < fixed_pct) begin
        burst.kind = BURST_FIXED;
        burst.len  = 8'($urandom_range(15, 0));
      end else if (pick < fixed_pct + illegal_pct) begin
        // Illegal bursts: too wide, reserved type, bad WRAP length or
        // alignment, INCR across 4 KB
        burst.len = 8'($urandom_range(7, 0));
        case ($urandom_range(
            4, 0
        ))
          0: begin
            burst.kind = BURST_INCR;
            burst.size = 3'($urandom_range(7, 6));
          end
          1: burst.kind = 2'd3;
          2: begin
            burst.kind = BURST_WRAP;
            burst.len  = 8'(2 + 2 * $urandom_range(6, 0));
          end
          3: begin
            burst.kind = BURST_WRAP;
            burst.len = 8'd3;
            burst.size = 3'($urandom_range(5, 1));
            burst.addr[0] = 1;
          end
          default: begin
            burst.kind = BURST_INCR;
            burst.size = 3'd5;
            burst.len = 8'($urandom_range(15, 1));
            burst.addr[11:0] = 12'(4096 - 32 * $urandom_range(int'(burst.len), 1));
          end
        endcase
      end else if (pick < fixed_pct + illegal_pct + wrap_pct) begin
        burst.kind = BURST_WRAP;
        burst.len  = 8'((2 << $urandom_range(3, 0)) - 1);
        burst.addr = burst.addr >> burst.size << burst.size;
      end else begin
        burst.kind = BURST_INCR;
        pick = $urandom_range(99, 0);
        if (pick < 25) burst.len = 0;
        else if (pick < 65) burst.len = 8'($urandom_range(15, 1));
        else burst.len = 8'($urandom_range(max_len - 1, 0));
        if (burst.len > max_len - 1) burst.len = 8'(max_len - 1);
        bytes = 1 << burst.size;
        while ((int'(burst.len) + 1) * bytes > 4096) burst.len = burst.len >> 1;
        room = 4096 - (int'(burst.len) + 1) * bytes;
        burst.addr[11:0] = 12'($urandom_range(room, 0) / bytes * bytes);
        if (chance(30)) burst.addr[11:0] = burst.addr[11:0] + 12'($urandom_range(bytes - 1, 0));
      end
      burst.plan();
      return burst;
    endfunction

    // A write of an ID that is still writing, to lines of that write
    function io_burst same_id_write();
      io_burst older;
      io_burst burst;
      if (sb.writes.size() == 0) return null;
      older = sb.writes[$urandom_range(sb.writes.size()-1, 0)];
      if (older.err) return null;
      burst = new();
      burst.write = 1;
      burst.id = older.id;
      burst.kind = BURST_INCR;
      burst.size = older.size > 5 ? 3'd5 : older.size;
      burst.len = 8'($urandom_range(7, 0));
      burst.addr = older.addr >> 6 << 6;
      if (((burst.addr & 44'hfff) + (int'(burst.len) + 1) * (1 << burst.size)) > 4096)
        burst.len = 0;
      burst.plan();
      return burst;
    endfunction

    // Bank of a line, low line-address bits folded with the lowest tag bits
    function int bank_of(line_t line);
      bit [37:0] low = line & ((38'd1 << bank_bits) - 1);
      bit [37:0] tag = (line >> (bank_bits + set_bits)) & ((38'd1 << bank_bits) - 1);
      return int'(low ^ tag);
    endfunction

    function io_burst stream_burst(bit write);
      io_burst burst = new();
      burst.write = write;
      burst.id = 6'(write ? writes_made % ids : reads_made % ids);
      burst.kind = BURST_INCR;
      burst.size = 3'd5;
      burst.len = 8'(stream_beats - 1);
      if (stream_random) begin
        int room = 4096 / (32 * stream_beats);
        burst.addr = {pages[$urandom_range(pages.size()-1, 0)], 12'(0)};
        burst.addr = burst.addr + 44'(32 * stream_beats * $urandom_range(room - 1, 0));
      end else begin
        burst.addr = stream_addr[write];
        stream_addr[write] = stream_addr[write] + 44'(32 * stream_beats);
      end
      while (stream_bank >= 0 && bank_of(line_t'(burst.addr >> 6)) != stream_bank)
        burst.addr = burst.addr + 44'd64;
      burst.plan();
      return burst;
    endfunction

    function void make(bit write);
      io_burst burst = null;
      for (int tries = 0; tries < 8 && burst == null; tries++) begin
        if (stream) burst = stream_burst(write);
        else if (write && chance(same_id_pct)) burst = same_id_write();
        else burst = random_burst(write);
        if (burst != null && sb.conflicts(burst)) burst = null;
      end
      if (burst == null) return;
      if (write) begin
        burst.make_data(stream ? 100 : full_pct, stream ? 0 : zero_pct, stream ? 0 : stray_pct);
        aw_todo.push_back(burst);
        w_todo.push_back(burst);
        writes_made++;
      end else begin
        ar_todo.push_back(burst);
        reads_made++;
      end
      sb.made(burst);
    endfunction

    // DRIVE (after the falling edge)
    // A burst of each kind, valid in this cycle
    function void kick();
      if (ar_cur == null && reads_made < reads_total) begin
        make(0);
        if (ar_todo.size() > 0) ar_cur = ar_todo.pop_front();
      end
      if (aw_cur == null && writes_made < writes_total) begin
        make(1);
        if (aw_todo.size() > 0) aw_cur = aw_todo.pop_front();
      end
    endfunction

    function void drive(longint now);
      cycle = now;
      if (reads_made < reads_total && chance(issue_pct)) make(0);
      if (writes_made < writes_total && chance(issue_pct)) make(1);

      if (ar_cur == null && ar_todo.size() > 0 && chance(valid_pct)) ar_cur = ar_todo.pop_front();
      vif.arvalid = ar_cur != null;
      if (ar_cur != null) begin
        if (ar_cur.offered < 0) ar_cur.offered = now;
        vif.arid = ar_cur.id;
        vif.araddr = ar_cur.addr;
        vif.arlen = ar_cur.len;
        vif.arsize = ar_cur.size;
        vif.arburst = ar_cur.kind;
        vif.arlock = ar_cur.lock;
        vif.arcache = ar_cur.cache;
        vif.arprot = ar_cur.prot;
      end

      if (aw_cur == null && aw_todo.size() > 0 && chance(valid_pct)) aw_cur = aw_todo.pop_front();
      vif.awvalid = aw_cur != null;
      if (aw_cur != null) begin
        vif.awid = aw_cur.id;
        vif.awaddr = aw_cur.addr;
        vif.awlen = aw_cur.len;
        vif.awsize = aw_cur.size;
        vif.awburst = aw_cur.kind;
        vif.awlock = aw_cur.lock;
        vif.awcache = aw_cur.cache;
        vif.awprot = aw_cur.prot;
      end

      if (!w_holding && w_todo.size() > 0 && (w_lead != 0 || w_todo[0].accepted) && chance(
              valid_pct
          ))
        w_holding = 1;
      vif.wvalid = w_holding;
      if (w_holding) begin
        vif.wdata = w_todo[0].wdata[w_beat];
        vif.wstrb = w_todo[0].wstrb[w_beat];
        vif.wlast = w_beat == w_todo[0].beats() - 1;
      end

      vif.rready = chance(rready_pct);
      vif.bready = chance(bready_pct);
    endfunction

    // SAMPLE (before the rising edge)
    function void sample ();
      if (vif.arvalid && vif.arready) begin
        if (first_ar < 0) first_ar = cycle;
        sb.accepted(ar_cur);
        if (!ar_cur.err) lines_read += ar_cur.ops.size();
        ar_cur = null;
      end
      if (vif.awvalid && vif.awready) begin
        if (first_aw < 0) first_aw = cycle;
        sb.accepted(aw_cur);
        lines_written += aw_cur.ops.size();
        aw_cur = null;
      end
      if (vif.wvalid && vif.wready) begin
        w_todo[0].beats_done++;
        w_holding = 0;
        w_beat++;
        if (w_beat == w_todo[0].beats()) begin
          void'(w_todo.pop_front());
          w_beat = 0;
        end
      end
      if (vif.rvalid && vif.rready) begin
        if (sb.rd_queue[vif.rid].size() > 0 && sb.rd_queue[vif.rid][0].first_beat < 0) begin
          io_burst burst = sb.rd_queue[vif.rid][0];
          int latency = int'(cycle - burst.offered);
          burst.first_beat = cycle;
          read_latency_sum += latency;
          read_latency_count++;
          if (latency > worst_read) begin
            worst_read  = latency;
            worst_burst = burst;
          end
        end
        sb.r_beat(vif.rid, vif.rdata, vif.rresp, vif.rlast);
        if (first_r < 0) first_r = cycle;
        last_r = cycle;
      end
      if (vif.bvalid && vif.bready) begin
        sb.b_resp(vif.bid, vif.bresp);
        last_b = cycle;
      end
    endfunction
  endclass

  // BANK STUB
  // Stands for the crossbar and one bank. It grants the head after a random
  // delay, never in two cycles in a row, answers in any order after a random
  // latency and holds RSP_SLOTS response slots for the port.
  class io_stub_op;
    bit write;
    bit [1:0] status;
    bit [5:0] txn;
    bit [43:0] addr;
    bit [63:0] strb;
    line_data_t data;
    longint due;
    io_op op;
  endclass

  class io_bank_stub;
    virtual io_bank_if vif;
    int bank;
    io_scoreboard sb;
    io_memory mem;
    longint cycle;

    // KNOBS
    int grant_pct = 50;
    int latency_min = 2;
    int latency_max = 40;
    int pause_pct = 2;  // chance to stop granting for a while
    int max_pending = 12;
    int error_permille = 50;
    int grant_every;  // grant only in every n-th cycle, as a loaded bank does

    // STATE
    bit grant_next;
    int pause;
    io_stub_op pending[$];
    io_stub_op data_second;
    int slots;
    int ops_taken;
    int max_seen_pending;
    int reads_open;  // granted and not yet answered

    function new(virtual io_bank_if vif, int bank, io_scoreboard sb, io_memory mem);
      this.vif  = vif;
      this.bank = bank;
      this.sb   = sb;
      this.mem  = mem;
      reset();
    endfunction

    function void reset();
      grant_next = 0;
      pause = 0;
      pending.delete();
      data_second = null;
      slots = RSP_SLOTS;
      vif.grant = 0;
      vif.rspd_valid = 0;
      vif.rspc_valid = 0;
    endfunction

    function bit idle();
      return pending.size() == 0 && data_second == null;
    endfunction

    function int pick_due(bit write);
      int due[$];
      foreach (pending[i])
      if (pending[i].write == write && pending[i].due <= cycle) due.push_back(i);
      if (due.size() == 0) return -1;
      return due[$urandom_range(due.size()-1, 0)];
    endfunction

    function void drive(longint now);
      int i;
      cycle = now;
      vif.grant = grant_next;

      // Data port, two beats on consecutive cycles, critical half first
      vif.rspd_valid = 0;
      if (data_second != null) begin
        drive_beat(data_second, 1);
        data_second = null;
      end else if (slots > 0) begin
        i = pick_due(0);
        if (i >= 0) begin
          data_second = pending[i];
          pending.delete(i);
          slots--;
          drive_beat(data_second, 0);
        end
      end

      // Control port
      vif.rspc_valid = 0;
      i = slots > 0 ? pick_due(1) : -1;
      if (i >= 0) begin
        io_stub_op write = pending[i];
        pending.delete(i);
        slots--;
        vif.rspc_valid = 1;
        vif.rspc_opcode = RSP_IO_DONE;
        vif.rspc_status = write.status;
        vif.rspc_txn = write.txn;
        if (write.status == STATUS_OKAY)
          mem.write(line_t'(write.addr >> 6), write.strb, write.data);
        if (write.op != null) write.op.done = 1;
      end
    endfunction

    function void drive_beat(io_stub_op read, bit second);
      line_t line = line_t'(read.addr >> 6);
      bit half = read.addr[5] ^ second;
      line_data_t value = mem.read(line);
      vif.rspd_valid = 1;
      vif.rspd_opcode = RSP_IO_DATA;
      vif.rspd_status = read.status;
      vif.rspd_txn = read.txn;
      vif.rspd_half = half;
      vif.rspd_last = second;
      // Data of an error beat is wrong on purpose
      vif.rspd_data = read.status == STATUS_OKAY ? value[half*256+:256] : ~value[half*256+:256];
      if (second && read.op != null) read.op.done = 1;
    endfunction

    function bit [1:0] random_status();
      if ($urandom_range(999, 0) >= error_permille) return STATUS_OKAY;
      case ($urandom_range(
          2, 0
      ))
        0: return STATUS_BUS_ERR;
        1: return STATUS_DEC_ERR;
        default: return STATUS_ECC_ERR;
      endcase
    endfunction

    function void sample ();
      if (vif.grant) begin
        io_stub_op op = new();
        if (!vif.req_valid) sb.error($sformatf("bank %0d: granted with no head", bank));
        op.txn = vif.req_txn;
        op.addr = vif.req_addr;
        op.due = cycle + $urandom_range(latency_max, latency_min);
        op.status = random_status();
        case (vif.req_opcode)
          BOP_IO_READ: begin
            op.write = 0;
            op.op = sb.read_op(bank, vif.req_addr);
          end
          BOP_IO_WRITE, BOP_IO_MERGE: begin
            op.write = 1;
            op.strb = vif.req_wstrb;
            op.data = vif.req_wdata;
            op.op = sb.write_op(bank, vif.req_opcode, vif.req_addr, vif.req_wstrb, vif.req_wdata);
            if (vif.req_wstrb == 0) sb.error($sformatf("bank %0d: write with no strobe", bank));
          end
          default: sb.error($sformatf("bank %0d: opcode %0d", bank, vif.req_opcode));
        endcase
        if (op.op != null) op.op.status = op.status;
        pending.push_back(op);
        ops_taken++;
        if (pending.size() > max_seen_pending) max_seen_pending = pending.size();
      end
      if (vif.rsp_free) begin
        slots++;
        if (slots > RSP_SLOTS)
          sb.error($sformatf("bank %0d: response slot freed that was not in use", bank));
      end
      if (pause > 0) pause--;
      else if (chance(pause_pct)) pause = $urandom_range(30, 1);
      grant_next = vif.req_valid && !vif.grant && pause == 0 && pending.size() < max_pending;
      grant_next = grant_next && chance(grant_pct);
      grant_next = grant_next && (grant_every == 0 || cycle % grant_every == 0);
      reads_open = 0;
      foreach (pending[i]) if (!pending[i].write) reads_open++;
      if (data_second != null) reads_open++;
    endfunction
  endclass

  // ENVIRONMENT
  class io_env;
    virtual io_sys_if sys;
    virtual cl2_axi_if axi;
    io_memory mem;
    io_scoreboard sb;
    io_master master;
    io_bank_stub stubs[$];
    longint cycle;

    // KNOBS
    int max_cycles = 400000;
    int stall_limit = 3000;
    int resets;
    int reset_gap = 3000;
    int init_min = 2;
    int init_max = 40;
    bit stream;
    real min_rate;  // lines per cycle a stream must reach, 0 for none
    int wait_cap;  // most one-line reads accepted and not granted per bank, 0 for no check
    int max_latency;  // first ARVALID to first R beat, 0 for no check

    // STATE
    bit in_reset;
    int init_wait;
    bit init_seen;  // init done was high in an earlier cycle
    int resets_done;
    longint next_reset;
    longint last_progress;
    int cycle_r_accesses;
    int init_accesses;
    int busy_resets;  // resets with bursts in flight
    int waiting[4];  // lines accepted and not yet granted per bank
    int most_waiting;
    bit multi_line;  // a read of more than one line was accepted
    longint open_sum;  // reads open at the banks, summed over the measured cycles
    longint open_cycles;

    function new(virtual io_sys_if sys, virtual cl2_axi_if axi, io_memory mem, io_scoreboard sb,
                 io_master master);
      this.sys = sys;
      this.axi = axi;
      this.mem = mem;
      this.sb = sb;
      this.master = master;
    endfunction

    function void fail(string reason);
      $display("TEST FAILED: cycle %0d: %s", cycle, reason);
      $fatal(1);
    endfunction

    function bit all_idle();
      foreach (stubs[b]) if (!stubs[b].idle()) return 0;
      return master.idle();
    endfunction

    function void enter_reset();
      in_reset = 1;
      sys.rst_n = 0;
      sys.init_done = 0;
    endfunction

    // Every reset starts the burst budget again, so traffic runs into every
    // reset and the last interval finishes a whole budget.
    function void clear();
      master.reset();
      master.reads_made = 0;
      master.writes_made = 0;
      foreach (stubs[b]) stubs[b].reset();
      sb.clear();
      init_seen = 0;
      foreach (waiting[b]) waiting[b] = 0;
    endfunction

    task run();
      int reset_left = 4;
      enter_reset();
      clear();
      forever begin
        @(negedge sys.clk);
        cycle++;
        sb.cycle = cycle;
        if (cycle > max_cycles) fail($sformatf("watchdog expired after %0d cycles", cycle));
        if (in_reset) begin
          if (reset_left > 0) begin
            reset_left--;
            #4ns;
            check_reset_outputs();
            continue;
          end
          release_reset();
        end else if (resets_done < resets && cycle >= next_reset) begin
          // Reset in the middle of traffic, asserted inside the cycle
          #($urandom_range(3, 1) * 1ns);
          if (!sb.idle()) busy_resets++;
          enter_reset();
          #0.5ns;
          check_reset_outputs();
          clear();
          reset_left = $urandom_range(3, 0);
          resets_done++;
          continue;
        end else begin
          drive_all();
        end
        sample_cycle();
      end
    endtask

    // Reset is released after a falling edge, so this cycle is cycle R.
    // Bursts may be valid in cycle R and wait for initialization.
    function void release_reset();
      sys.rst_n = 1;
      in_reset = 0;
      init_wait = $urandom_range(init_max, init_min);
      next_reset = cycle + $urandom_range(reset_gap, reset_gap / 4);
      last_progress = cycle;
      if (!stream && (resets_done == 0 || chance(75))) master.kick();
      drive_all();
      if (axi.arvalid || axi.awvalid) cycle_r_accesses++;
    endfunction

    function void drive_all();
      master.drive(cycle);
      foreach (stubs[b]) stubs[b].drive(cycle);
      if (init_wait == 0 && !sys.init_done) begin
        sys.init_done = 1;
        // An access valid in the cycle initialization ends
        if (!stream && chance(50)) begin
          master.kick();
          master.drive(cycle);
          if (axi.arvalid || axi.awvalid) init_accesses++;
        end
      end else if (init_wait > 0) init_wait--;
    endfunction

    // Counted from the handshake of a read to the grant of each of its
    // lines, by the bank hash computed here
    function void count_waiting();
      if (axi.arvalid && axi.arready && master.ar_cur != null && !master.ar_cur.err) begin
        if (master.ar_cur.ops.size() > 1) multi_line = 1;
        foreach (master.ar_cur.ops[i]) begin
          int bank = master.bank_of(master.ar_cur.ops[i].line);
          waiting[bank] = waiting[bank] + 1;
        end
      end
      foreach (stubs[b])
      if (stubs[b].vif.grant && stubs[b].vif.req_opcode == BOP_IO_READ) waiting[b] = waiting[b] - 1;
      foreach (stubs[b]) if (waiting[b] > most_waiting) most_waiting = waiting[b];
      if (wait_cap > 0 && !multi_line && most_waiting > wait_cap)
        fail($sformatf("%0d one-line reads accepted and waiting for one bank", most_waiting));
    endfunction

    function void check_reset_outputs();
      if (axi.arready || axi.awready || axi.wready || axi.rvalid || axi.bvalid)
        fail($sformatf(
             "AXI outputs not low in reset: arready %b awready %b wready %b rvalid %b bvalid %b",
             axi.arready,
             axi.awready,
             axi.wready,
             axi.rvalid,
             axi.bvalid
             ));
      foreach (stubs[b])
      if (stubs[b].vif.req_valid || stubs[b].vif.rsp_free)
        fail($sformatf("bank %0d outputs not low in reset", b));
    endfunction

    task sample_cycle();
      bit progress;
      #4ns;

      // Closed until initialization is done
      if ((axi.arready || axi.awready || axi.wready) && !init_seen)
        fail($sformatf(
             "ready before initialization: arready %b awready %b wready %b",
             axi.arready,
             axi.awready,
             axi.wready
             ));
      if ($isunknown({axi.arready, axi.awready, axi.wready, axi.rvalid, axi.bvalid}))
        fail("AXI handshake output unknown out of reset");
      progress = (axi.arvalid && axi.arready) || (axi.awvalid && axi.awready);
      progress = progress || (axi.wvalid && axi.wready) || (axi.rvalid && axi.rready);
      progress = progress || (axi.bvalid && axi.bready);
      foreach (stubs[b]) progress = progress || stubs[b].vif.grant;
      count_waiting();
      master.sample();
      foreach (stubs[b]) stubs[b].sample();
      if (master.first_r >= 0 && (master.ar_cur != null || master.ar_todo.size() > 0
          || master.reads_made < master.reads_total)) begin
        foreach (stubs[b]) open_sum += stubs[b].reads_open;
        open_cycles++;
      end
      init_seen = init_seen || sys.init_done;
      if (sb.errors > 0) fail(sb.first_error);

      if (progress || all_idle()) last_progress = cycle;
      if (cycle - last_progress > stall_limit)
        fail($sformatf(
             "no progress for %0d cycles: %0d reads and %0d writes open",
             stall_limit,
             sb.reads.size(),
             sb.writes.size()
             ));
      if (resets_done == resets && all_idle() && master.reads_made + master.writes_made > 0)
        finish();
    endtask

    task finish();
      repeat (100) @(negedge sys.clk);
      if (sb.errors > 0) fail(sb.first_error);
      sb.check_end();
      if (sb.errors > 0) fail(sb.first_error);
      report();
      test_passed = 1;
      $finish;
    endtask

    function void report();
      real read_rate = 0;
      real write_rate = 0;
      longint read_cycles = master.last_r - master.first_ar + 1;
      longint write_cycles = master.last_b - master.first_aw + 1;
      bit errors_on = stubs[0].error_permille > 0;

      if (master.first_ar >= 0 && read_cycles > 1)
        read_rate = real'(master.lines_read) / real'(read_cycles);
      if (master.first_aw >= 0 && write_cycles > 1)
        write_rate = real'(master.lines_written) / real'(write_cycles);
      $display("reads %0d (%0d line operations), writes %0d (%0d full, %0d merge), resets %0d",
               sb.reads_done, sb.read_ops, sb.writes_done, sb.full_ops, sb.merge_ops, resets_done);
      $display("error bursts %0d read %0d write, exclusive %0d", sb.err_reads, sb.err_writes,
               sb.lock_bursts);
      $display("writes behind their ID %0d, R interleaves %0d", sb.writes_behind, sb.interleaves);
      $display("RRESP okay %0d slverr %0d decerr %0d", sb.r_resp_seen[0], sb.r_resp_seen[2],
               sb.r_resp_seen[3]);
      $display("BRESP okay %0d slverr %0d decerr %0d", sb.b_resp_seen[0], sb.b_resp_seen[2],
               sb.b_resp_seen[3]);
      $display("accesses valid in cycle R %0d, when initialization ends %0d", cycle_r_accesses,
               init_accesses);
      $display("resets with bursts in flight %0d", busy_resets);

      if (master.read_latency_count > 0)
        $display("first ARVALID to first R beat: worst %0d cycles (ID %0d at %h), average %0.1f",
                 master.worst_read, master.worst_burst.id, master.worst_burst.addr,
                 real'(master.read_latency_sum) / real'(master.read_latency_count));
      $display("most lines accepted and waiting for one bank %0d", most_waiting);
      if (max_latency > 0 && master.worst_read > max_latency)
        fail($sformatf("a read took %0d cycles to its first R beat", master.worst_read));

      if (stream && master.stream_beats == 2 && master.reads_total > 0) begin
        real data_rate = real'(master.lines_read) / real'(master.last_r - master.first_r + 1);
        real open_avg = open_cycles == 0 ? 0.0 : real'(open_sum) / real'(open_cycles);
        $display("throughput: one-line reads %0.3f lines per cycle from the first to the last R beat (%0d lines)",
                 data_rate, master.lines_read);
        $display("reads open at the banks %0.1f on average while the master had reads to send",
                 open_avg);
        if (data_rate < min_rate) fail($sformatf("one-line read stream below %0.3f", min_rate));
        return;
      end

      if (stream) begin
        if (master.reads_total > 0) begin
          $display("throughput: streaming read %0.3f lines per cycle (%0d lines)", read_rate,
                   master.lines_read);
          $display("first R beat %0d cycles after the first AR", master.first_r - master.first_ar);
          if (read_rate < min_rate) fail($sformatf("streaming read below %0.3f", min_rate));
        end
        if (master.writes_total > 0) begin
          $display("throughput: streaming write %0.3f lines per cycle (%0d lines)", write_rate,
                   master.lines_written);
          if (write_rate < min_rate) fail($sformatf("streaming write below %0.3f", min_rate));
        end
        return;
      end

      // The run must have reached the cases it is meant to check
      if (sb.reads_done >= 100 && master.ids > 1 && sb.interleaves == 0)
        fail("no read reordering seen");
      if (sb.writes_done >= 100 && (sb.full_ops == 0 || sb.merge_ops == 0))
        fail("no full or no merge writes");
      if (sb.writes_done >= 100 && master.same_id_pct > 0 && sb.writes_behind == 0)
        fail("no write waited for an older write of its ID");
      if (errors_on && sb.reads_done >= 100 && (sb.r_resp_seen[2] == 0 || sb.r_resp_seen[3] == 0))
        fail("not every error response was seen on R");
      if (errors_on && sb.writes_done >= 100 && (sb.b_resp_seen[2] == 0 || sb.b_resp_seen[3] == 0))
        fail("not every error response was seen on B");
      if (sb.reads_done >= 100 && sb.err_reads == 0) fail("no FIXED or illegal read");
      if (sb.writes_done >= 100 && sb.err_writes == 0) fail("no FIXED or illegal write");
      if (cycle_r_accesses == 0) fail("no access valid in cycle R");
      if (resets >= 4 && init_accesses == 0) fail("no access valid when initialization ends");
      if (resets >= 4 && busy_resets == 0) fail("no reset with bursts in flight");
    endfunction
  endclass

endpackage
