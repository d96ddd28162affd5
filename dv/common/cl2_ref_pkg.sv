package cl2_ref_pkg;

  `include "cl2_defs.vh"

  // TYPES
  typedef bit [CL2_LA_W-1:0] line_t;
  typedef bit [CL2_LINE_W-1:0] line_data_t;
  typedef bit [63:0] word_t;

  localparam int WORDS = CL2_LINE_W / 64;  // 64-bit words per line

  typedef enum bit [1:0] {
    MESI_I,
    MESI_S,
    MESI_E,
    MESI_M
  } mesi_t;

  // GEOMETRY
  // Mirrors the bank hash of the geometry include file so that tests can
  // place lines in a chosen bank and set.
  class cl2_geometry;
    int banks;
    int sets;
    int bank_w;
    int set_w;
    int tag_lsb;

    function new(int banks, int sets);
      this.banks = banks;
      this.sets = sets;
      bank_w = (banks > 1) ? $clog2(banks) : 0;
      set_w = $clog2(sets);
      tag_lsb = bank_w + set_w;
    endfunction

    function int bank_of(line_t la);
      int mask = (1 << bank_w) - 1;
      if (bank_w == 0) return 0;
      return (int'(la) ^ int'(la >> tag_lsb)) & mask;
    endfunction

    function int set_of(line_t la);
      return int'(la >> bank_w) & (sets - 1);
    endfunction

    function longint tag_of(line_t la);
      return longint'(la >> tag_lsb);
    endfunction

    // AXI master port serving a bank
    function int port_of(line_t la);
      return (banks == 4) ? bank_of(la) / 2 : bank_of(la);
    endfunction

    function line_t line_of(int bank, int set, longint tag);
      line_t la = line_t'(tag) << tag_lsb;
      la |= line_t'(set) << bank_w;
      if (bank_w > 0) la |= line_t'((bank ^ int'(tag)) & ((1 << bank_w) - 1));
      return la;
    endfunction
  endclass

  // TRANSACTIONS
  class cl2_request;
    int core;
    bit [1:0] opcode;
    line_t line;
    bit [5:0] txn;
    longint cycle;  // REQ valid cycle
    int fill_errors_at_issue;
    bit [3:0] amo_op;
    bit amo_size;
    word_t amo_data;
    bit [5:0] amo_offset;  // byte offset in the line, as driven on the port
    bit amo_offset_set;
  endclass

  class cl2_response;
    int core;
    bit [2:0] opcode;
    bit [1:0] status;
    bit [5:0] txn;
    bit [6:0] ctag;
    bit first_half;  // half of the first beat
    line_data_t data;
    longint first_cycle;
  endclass

  // PER-LINE RECORD
  class cl2_line_record;
    line_data_t latest;  // value of the last store in per-address order
    mesi_t holder[CL2_NCORE];  // L1 state as the L2 directory must see it
    bit release_pending[CL2_NCORE];  // WriteBack or Evict sent, no WbAck yet
    bit released[CL2_NCORE];  // released and not granted again since
    bit release_snooped[CL2_NCORE];  // a snoop found the core in I since its last release
    bit grant_open[CL2_NCORE];  // grant received, CompAck not yet sent
    bit backinv_due[CL2_NCORE];  // memory write seen while this core held the line
    longint backinv_since[CL2_NCORE];
    longint gave_up[CL2_NCORE];  // last release, WbAck or SnpRespI of a copy
    longint snooped[CL2_NCORE];  // last snoop of the line
    int fill_errors;
    int writes_outstanding;  // AXI writes between AW and B
  endclass

  // FAR-ATOMIC RECORDS
  // One AMO from its REQ to its AmoResult
  class cl2_amo;
    int id;
    cl2_request req;
    bit [CL2_NCORE-1:0] holders;  // cores that held the line at the REQ
    bit [CL2_NCORE-1:0] lost;  // of those, cores that have given it up since

    // The word of a line written by an I/O burst, kept as an AMO that
    // merges strobed bytes
    bit io;
    int io_word;
    bit [7:0] io_mask;
    word_t io_data;
    int io_burst;
    bit [5:0] io_id;

    function int word();
      return io ? io_word : int'(req.amo_offset[5:3]);
    endfunction
  endclass

  // One possible history of a word while AMOs on it are in flight. Applied
  // AMOs are those whose effect is assumed and whose AmoResult is not in yet.
  class cl2_amo_guess;
    word_t value;
    cl2_amo applied[$];
    word_t old[$];
    bit [63:0] used;  // search only
    int count;
    word_t trail[$];  // values the word passed through on the way here


    function cl2_amo_guess copy();
      cl2_amo_guess twin = new();
      twin.value = value;
      twin.applied = applied;
      twin.old = old;
      twin.used = used;
      twin.count = count;
      twin.trail = trail;
      return twin;
    endfunction

    function int find(cl2_amo amo);
      foreach (applied[i]) if (applied[i] == amo) return i;
      return -1;
    endfunction

    function string key();
      string pairs[$];
      string text;
      foreach (applied[i]) pairs.push_back($sformatf("%0d:%h", applied[i].id, old[i]));
      pairs.sort();
      text = $sformatf("%h", value);
      foreach (pairs[i]) text = {text, " ", pairs[i]};
      return text;
    endfunction
  endclass

  class cl2_amo_line;
    cl2_amo open[$];  // in REQ order
    cl2_amo_guess guesses[WORDS][$];
  endclass

  // SNOOPS AT THE CORE PORTS
  // A snoop is outstanding at its core's port from its SNP cycle until the
  // first beat of the core's answer. A snoop response sent while no snoop
  // with its tag is outstanding there is a stray, which the L2 drops.
  class cl2_port_snoop;
    bit opcode;
    line_t line;
    bit [7:0] stag;
    longint cycle;
  endclass

  class cl2_stray;
    bit [2:0] opcode;
    line_t line;
    bit [7:0] stag;
    line_data_t data;
    longint cycle;
  endclass

  // REFERENCE MODEL
  // Transaction-level model of the cache, its directory and memory. Each
  // method is called when the event is seen at a port; the method checks the
  // event against the specification and updates the state. A failed check
  // calls error(); callers stop the test when errors is non-zero.
  class cl2_ref_model;
    cl2_geometry geom;
    longint cycle;
    int errors;
    string first_error;
    int verbose;

    line_data_t memory[line_t];
    cl2_line_record lines[line_t];
    cl2_request outstanding[CL2_NCORE][int];  // by txn
    line_t releases[CL2_NCORE][int];  // WriteBack/Evict by txn
    int backinv_limit = 4000;  // cycles a holder may keep a line after its memory write

    // STATISTICS
    int stat_grants[8];
    int stat_snoops;
    int stat_snoop_data;
    int stat_writebacks;
    int stat_evicts;
    int stat_fills;
    int stat_mem_writes;
    int stat_loads;
    int stat_stores;
    int stat_error_grants;
    int stat_unsupp;
    int stat_snoop_crossing;  // snoop met the core's own WriteBack or Evict
    int stat_upgrade_lost;  // CleanUnique answered with DataUnique
    int stat_shared_uncached;  // DataShared with no other holder
    int stat_shared_chain;  // of those, another ReadShared of the line open
    int stat_shared_lost;  // of those, another copy given up or snooped since the REQ

    function new(cl2_geometry geom);
      this.geom = geom;
    endfunction

    // HELPERS
    function void error(string message);
      string text = $sformatf("[%0d] MODEL ERROR %s", cycle, message);
      if (errors == 0) first_error = text;
      errors++;
      $display("%s", text);
    endfunction

    function void note(string message);
      if (verbose > 0) $display("[%0d] %s", cycle, message);
    endfunction

    static function line_data_t initial_data(line_t la);
      line_data_t data;
      for (int w = 0; w < WORDS; w++) data[w*64+:64] = {4'hF, 6'd0, la, 16'(w)};
      return data;
    endfunction

    static function word_t store_value(int core, longint serial);
      return {4'(core + 1), 12'h5A5, 48'(serial)};
    endfunction

    function line_data_t memory_value(line_t la);
      if (!memory.exists(la)) memory[la] = initial_data(la);
      return memory[la];
    endfunction

    function cl2_line_record line(line_t la);
      if (!lines.exists(la)) begin
        cl2_line_record record = new();
        record.latest = memory_value(la);
        foreach (record.holder[c]) begin
          record.holder[c] = MESI_I;
          record.gave_up[c] = -1;
          record.snooped[c] = -1;
        end
        lines[la] = record;
      end
      return lines[la];
    endfunction

    function mesi_t holder_state(int core, line_t la);
      return line(la).holder[core];
    endfunction

    function line_data_t latest(line_t la);
      return line(la).latest;
    endfunction

    function int holders(line_t la, int except = -1);
      cl2_line_record record = line(la);
      int count = 0;
      foreach (record.holder[c]) if (c != except && record.holder[c] != MESI_I) count++;
      return count;
    endfunction

    function int owners(line_t la, int except = -1);
      cl2_line_record record = line(la);
      int count = 0;
      foreach (record.holder[c])
        if (c != except && record.holder[c] inside {MESI_E, MESI_M}) count++;
      return count;
    endfunction

    // Single writer or several readers for one line
    function void check_line(line_t la);
      if (owners(la) > 1 || (owners(la) == 1 && holders(la) > 1))
        error($sformatf("line %h: %0d owners with %0d holders", la, owners(la), holders(la)));
    endfunction

    static function string req_name(bit [1:0] opcode);
      case (opcode)
        CL2_REQ_READ_SHARED: return "ReadShared";
        CL2_REQ_READ_UNIQUE: return "ReadUnique";
        CL2_REQ_CLEAN_UNIQUE: return "CleanUnique";
        default: return "AMO";
      endcase
    endfunction

    static function string rsp_name(bit [2:0] opcode);
      case (opcode)
        CL2_RSP_DATA_SHARED: return "DataShared";
        CL2_RSP_DATA_UNIQUE: return "DataUnique";
        CL2_RSP_UPGRADE_ACK: return "UpgradeAck";
        CL2_RSP_WB_ACK: return "WbAck";
        CL2_RSP_AMO_RESULT: return "AmoResult";
        default: return $sformatf("rsp%0d", opcode);
      endcase
    endfunction

    // CORE SIDE
    function void request(cl2_request req);
      cl2_line_record record = line(req.line);
      if (outstanding[req.core].exists(int'(req.txn)))
        error($sformatf("core %0d reuses txn %0d", req.core, req.txn));
      if (req.opcode != CL2_REQ_AMO && record.release_pending[req.core])
        error($sformatf("core %0d requests line %h with its release outstanding", req.core, req.line));
      req.cycle = cycle;
      req.fill_errors_at_issue = record.fill_errors;
      outstanding[req.core][int'(req.txn)] = req;
      note($sformatf("core %0d %s %h txn %0d", req.core, req_name(req.opcode), req.line, req.txn));
      if (req.opcode == CL2_REQ_AMO && amo_checks) amo_request(req);
    endfunction

    function cl2_request lookup(int core, bit [5:0] txn);
      if (!outstanding[core].exists(int'(txn))) return null;
      return outstanding[core][int'(txn)];
    endfunction

    // Complete response (both beats for data). Returns the state the core
    // installs, MESI_I when it must not install.
    function mesi_t response(cl2_response rsp);
      cl2_request req = lookup(rsp.core, rsp.txn);
      cl2_line_record record;
      mesi_t own;
      string where;

      if (rsp.opcode == CL2_RSP_WB_ACK) begin
        stat_grants[CL2_RSP_WB_ACK]++;
        wb_ack(rsp.core, rsp.txn, rsp.status);
        return MESI_I;
      end
      if (req == null) begin
        error($sformatf("core %0d %s txn %0d matches no request", rsp.core, rsp_name(rsp.opcode), rsp.txn));
        return MESI_I;
      end
      outstanding[rsp.core].delete(int'(rsp.txn));
      record = line(req.line);
      own = record.holder[rsp.core];
      where = $sformatf("core %0d %s %h txn %0d: %s status %0d", rsp.core, req_name(req.opcode),
                        req.line, req.txn, rsp_name(rsp.opcode), rsp.status);
      if (rsp.opcode < 8) stat_grants[rsp.opcode]++;

      // AMO
      if (req.opcode == CL2_REQ_AMO && amo_checks) return amo_response(req, rsp, where);
      if (req.opcode == CL2_REQ_AMO) begin
        if (rsp.opcode != CL2_RSP_AMO_RESULT) error({where, " (AMO needs AmoResult)"});
        else if (rsp.status != CL2_STATUS_UNSUPP) error({where, " (AMO unit not built, UNSUPP expected)"});
        stat_unsupp++;
        return MESI_I;
      end

      // Opcode for the request and the requester's state
      case (req.opcode)
        CL2_REQ_READ_SHARED:
        if (!(rsp.opcode inside {CL2_RSP_DATA_SHARED, CL2_RSP_DATA_UNIQUE})) error({where, " (illegal opcode)"});
        CL2_REQ_READ_UNIQUE:
        if (rsp.opcode != CL2_RSP_DATA_UNIQUE) error({where, " (illegal opcode)"});
        CL2_REQ_CLEAN_UNIQUE:
        if (own == MESI_S && rsp.opcode != CL2_RSP_UPGRADE_ACK)
          error({where, " (requester still a sharer, UpgradeAck expected)"});
        else if (own == MESI_I && rsp.opcode != CL2_RSP_DATA_UNIQUE)
          error({where, " (requester lost its copy, DataUnique expected)"});
        else if (own == MESI_I) stat_upgrade_lost++;
        default: ;
      endcase
      if (req.opcode != CL2_REQ_CLEAN_UNIQUE && own != MESI_I)
        error({where, $sformatf(" (requester already holds %s)", own.name())});

      // Status
      if (rsp.status == CL2_STATUS_ECC_ERR && ecc_response(req, rsp)) return MESI_I;
      if (rsp.status == CL2_STATUS_BUS_ERR) begin
        stat_error_grants++;
        if (rsp.opcode == CL2_RSP_UPGRADE_ACK) error({where, " (UpgradeAck has no fill to fail)"});
        else if (record.fill_errors <= req.fill_errors_at_issue)
          error({where, " (bus error without a failed fill since the request)"});
        return MESI_I;
      end
      if (rsp.status != CL2_STATUS_OKAY) begin
        error({where, " (unexpected status)"});
        return MESI_I;
      end

      // Coherence at the moment of the grant
      if (rsp.opcode == CL2_RSP_DATA_SHARED && owners(req.line, rsp.core) != 0)
        error({where, " (another core holds the line E or M)"});
      if (rsp.opcode inside {CL2_RSP_DATA_UNIQUE, CL2_RSP_UPGRADE_ACK} && holders(req.line, rsp.core) != 0)
        error({where, $sformatf(" (%0d other holders)", holders(req.line, rsp.core))});
      if (record.backinv_due[rsp.core])
        error({where, " (line was written to memory while held and never back-invalidated)"});

      if (rsp.opcode == CL2_RSP_DATA_SHARED && holders(req.line, rsp.core) == 0) shared_alone(req, where);

      // Data
      if (rsp.opcode != CL2_RSP_UPGRADE_ACK) amo_observe(req.line, rsp.data, req, where);
      if (rsp.opcode != CL2_RSP_UPGRADE_ACK && rsp.data != record.latest)
        error({where, $sformatf(" data %h expected %h", rsp.data, record.latest)});

      record.holder[rsp.core] = (rsp.opcode == CL2_RSP_DATA_SHARED) ? MESI_S : MESI_E;
      record.grant_open[rsp.core] = 1;
      record.released[rsp.core] = 0;
      check_line(req.line);
      return record.holder[rsp.core];
    endfunction

    // LONE DATASHARED
    // A ReadShared that finds no other copy may get DataShared when another
    // ReadShared of the line waits in its chain, or when the copy the bank
    // saw went away before the grant. The ports show these as another core's
    // ReadShared or an I/O read of the line still open, or a release, WbAck, snoop or SnpRespI of
    // another core since the REQ.
    function bit read_shared_open(line_t la, int except);
      foreach (outstanding[c])
        if (c != except)
          foreach (outstanding[c][t])
            if (outstanding[c][t].opcode == CL2_REQ_READ_SHARED && outstanding[c][t].line == la) return 1;
      return io_reads_open.exists(la);
    endfunction

    function bit copy_left_since(line_t la, int except, longint since);
      cl2_line_record record = line(la);
      foreach (record.holder[c])
        if (c != except && (record.release_pending[c] || record.gave_up[c] >= since || record.snooped[c] >= since))
          return 1;
      return 0;
    endfunction

    function void shared_alone(cl2_request req, string where);
      stat_shared_uncached++;
      if (read_shared_open(req.line, req.core)) stat_shared_chain++;
      else if (copy_left_since(req.line, req.core, req.cycle)) stat_shared_lost++;
      else error({where, " (no other copy, no other ReadShared of the line open, no copy given up since the REQ)"});
    endfunction

    function void comp_ack(int core, line_t la);
      line(la).grant_open[core] = 0;
    endfunction

    function void load(int core, line_t la, int word, word_t value);
      cl2_line_record record = line(la);
      stat_loads++;
      if (record.holder[core] == MESI_I) error($sformatf("core %0d loads %h without a copy", core, la));
      if (value != record.latest[word*64+:64])
        error($sformatf("core %0d load %h word %0d = %h, latest write %h", core, la, word, value,
                        record.latest[word*64+:64]));
    endfunction

    function void store(int core, line_t la, int word, word_t value);
      cl2_line_record record = line(la);
      stat_stores++;
      if (!(record.holder[core] inside {MESI_E, MESI_M}))
        error($sformatf("core %0d stores to %h in %s", core, la, record.holder[core].name()));
      record.holder[core] = MESI_M;
      record.latest[word*64+:64] = value;
      check_line(la);
    endfunction

    // Snoop received by a core
    function void snoop(int core, bit opcode, line_t la);
      cl2_line_record record = line(la);
      string where = $sformatf("core %0d %s %h", core, opcode ? "SnpInvalidate" : "SnpShared", la);
      stat_snoops++;
      if (record.grant_open[core]) error({where, " crosses a grant awaiting its CompAck"});
      if (record.release_pending[core] || record.released[core] && record.holder[core] == MESI_I)
        stat_snoop_crossing++;
      // A snoop overtaken by the core's WriteBack or Evict is still sent, and
      // may reach the core after the WbAck or after a new request of the
      // line. The bank has decided it before the release reached it, so a
      // release accounts for one such snoop.
      if (record.holder[core] == MESI_I) begin
        if (!record.release_pending[core] && !record.released[core])
          error({where, " to a core that holds no copy and has released none"});
        else if (record.release_snooped[core])
          error({where, " to a core in I whose last release has already met a snoop"});
        record.release_snooped[core] = 1;
      end
      if (opcode == CL2_SNP_SHARED && record.holder[core] == MESI_S)
        error({where, " to a sharer (only an owner gets SnpShared)"});
      if (opcode == CL2_SNP_INVALIDATE) record.backinv_due[core] = 0;
      record.snooped[core] = cycle;
    endfunction

    // Snoop response sent by a core, with the state it moves to
    function void snoop_response(int core, bit [2:0] opcode, line_t la, line_data_t data);
      cl2_line_record record = line(la);
      if (opcode inside {CL2_SRSP_INV_DATA, CL2_SRSP_SHARED_DATA}) begin
        stat_snoop_data++;
        if (data != record.latest) error($sformatf("core %0d snoop data for %h is stale", core, la));
      end
      record.holder[core] = (opcode inside {CL2_SRSP_SHARED, CL2_SRSP_SHARED_DATA}) ? MESI_S : MESI_I;
      if (record.holder[core] == MESI_I) begin
        record.backinv_due[core] = 0;
        record.gave_up[core] = cycle;
        amo_lost(core, la);
      end
    endfunction

    // Snoop response with the snoop it answers. An S answer to a
    // SnpInvalidate comes from no compliant L1, and the L2 treats it as the
    // I answer with the same data.
    function void snoop_answer(int core, bit snoop_opcode, bit [2:0] opcode, line_t la, line_data_t data);
      bit [2:0] taken = opcode;
      if (snoop_opcode == CL2_SNP_INVALIDATE && opcode == CL2_SRSP_SHARED) taken = CL2_SRSP_INV;
      if (snoop_opcode == CL2_SNP_INVALIDATE && opcode == CL2_SRSP_SHARED_DATA) taken = CL2_SRSP_INV_DATA;
      snoop_response(core, taken, la, data);
    endfunction

    // PORT SNOOPS AND STRAY RESPONSES
    cl2_port_snoop port_snoops[CL2_NCORE][int];  // outstanding at the port, by tag
    longint answer_cycle[CL2_NCORE];  // first beat of the last answer
    line_t answer_line[CL2_NCORE];  // line of that answer's snoop
    cl2_stray strays[CL2_NCORE][$];  // recent strays of each core
    int stray_window = 64;  // cycles a stray is kept for the early-response count
    int stat_strays[4];  // by opcode
    int stat_strays_absent_bank;  // bank field of a bank the build lacks
    int stat_strays_early;  // the snoop named by the tag came to the core later
    int stat_strays_early_near;  // of those, within 16 cycles
    int stat_strays_answering;  // sent in the cycle of the snoop it names
    int stat_strays_answering_other_line;  // of those, with the address of another line

    // Snoop seen on SNP. Returns 1 when a stray the core sent in the same
    // cycle answers it, with the answer already applied.
    function bit port_snoop(int core, bit opcode, line_t la, bit [7:0] stag);
      cl2_port_snoop snoop;
      string where = $sformatf("core %0d snoop %h tag %h", core, la, stag);
      if (port_snoops[core].exists(int'(stag)))
        error({where, $sformatf(" while its tag is outstanding for %h", port_snoops[core][int'(stag)].line)});
      if (int'(stag[7:6]) >= geom.banks) error({where, " names a bank the build lacks"});
      foreach (port_snoops[core][t])
        if (port_snoops[core][t].line == la)
          error({where, $sformatf(" while the snoop of tag %h for the same line is outstanding", 8'(t))});
      // The L2 sent this snoop before it could see an answer given in the
      // same cycle, so the answered snoop was still outstanding too.
      if (answer_cycle[core] == cycle && answer_line[core] == la)
        error({where, " in the cycle of the answer to another snoop of the same line"});
      for (int i = strays[core].size() - 1; i >= 0; i--) begin
        cl2_stray stray = strays[core][i];
        if (stray.stag != stag) continue;
        strays[core].delete(i);
        if (stray.cycle == cycle) begin
          stat_strays_answering++;
          if (stray.line != la) stat_strays_answering_other_line++;
          note({where, $sformatf(" answered by the response %0d sent in its cycle", stray.opcode)});
          // The L2 keeps its own copy, which the model does not follow
          if (holder_state(core, la) == MESI_M && !(stray.opcode inside {CL2_SRSP_INV_DATA, CL2_SRSP_SHARED_DATA}))
            error({where, " answered without data by a response sent in its cycle, the line is M"});
          snoop_answer(core, opcode, stray.opcode, la, stray.data);
          return 1;
        end
        stat_strays_early++;
        if (stray.cycle >= cycle - 16) stat_strays_early_near++;
      end
      snoop = new();
      snoop.opcode = opcode;
      snoop.line = la;
      snoop.stag = stag;
      snoop.cycle = cycle;
      port_snoops[core][int'(stag)] = snoop;
      return 0;
    endfunction

    // First beat of a snoop response. An answer closes the snoop its tag
    // names. A stray must name no snoop outstanding at the port, and it has
    // no effect unless a snoop with its tag is sent in the same cycle.
    function void port_response(int core, bit answer, bit [2:0] opcode, line_t la, bit [7:0] stag, line_data_t data);
      cl2_stray stray;
      bit open = port_snoops[core].exists(int'(stag));
      if (answer) begin
        if (!open) error($sformatf("core %0d answers tag %h, which is not outstanding at its port", core, stag));
        else begin
          answer_cycle[core] = cycle;
          answer_line[core] = port_snoops[core][int'(stag)].line;
        end
        port_snoops[core].delete(int'(stag));
        return;
      end
      if (open)
        error($sformatf("core %0d stray response %0d tag %h names the snoop of %h outstanding at its port", core,
                        opcode, stag, port_snoops[core][int'(stag)].line));
      stray = new();
      stray.opcode = opcode;
      stray.line = la;
      stray.stag = stag;
      stray.data = data;
      stray.cycle = cycle;
      strays[core].push_back(stray);
      while (strays[core].size() > 0 && strays[core][0].cycle < cycle - stray_window) void'(strays[core].pop_front());
      stat_strays[opcode[1:0]]++;
      if (int'(stag[7:6]) >= geom.banks) stat_strays_absent_bank++;
      note($sformatf("core %0d stray response %0d %h tag %h", core, opcode, la, stag));
    endfunction

    function void port_drop(int core);
      port_snoops[core].delete();
      answer_cycle[core] = -1;
      strays[core].delete();
    endfunction

    function int strays_sent();
      return stat_strays[0] + stat_strays[1] + stat_strays[2] + stat_strays[3];
    endfunction

    // WriteBack (dirty) or Evict (clean) sent by a core
    function void release_line(int core, bit writeback, line_t la, bit [5:0] txn, line_data_t data);
      cl2_line_record record = line(la);
      if (writeback) stat_writebacks++;
      else stat_evicts++;
      if (writeback && record.holder[core] != MESI_M)
        error($sformatf("core %0d WriteBack %h from %s", core, la, record.holder[core].name()));
      if (!writeback && !(record.holder[core] inside {MESI_S, MESI_E}))
        error($sformatf("core %0d Evict %h from %s", core, la, record.holder[core].name()));
      if (writeback && data != record.latest) error($sformatf("core %0d WriteBack %h is stale", core, la));
      if (releases[core].exists(int'(txn))) error($sformatf("core %0d reuses release txn %0d", core, txn));
      record.holder[core] = MESI_I;
      record.release_pending[core] = 1;
      record.released[core] = 1;
      record.release_snooped[core] = 0;
      record.backinv_due[core] = 0;
      record.gave_up[core] = cycle;
      releases[core][int'(txn)] = la;
      amo_lost(core, la);
    endfunction

    // WriteBack or Evict of a line the core does not hold. The L2 drops it
    // and answers WbAck, so the line's data and holders stay as they are.
    function void stray_release(int core, line_t la, bit [5:0] txn);
      if (line(la).holder[core] != MESI_I)
        error($sformatf("core %0d stray release of %h, which it holds %s", core, la, line(la).holder[core].name()));
      if (releases[core].exists(int'(txn))) error($sformatf("core %0d reuses release txn %0d", core, txn));
      releases[core][int'(txn)] = la;
    endfunction

    function void wb_ack(int core, bit [5:0] txn, bit [1:0] status);
      line_t la;
      if (!releases[core].exists(int'(txn))) begin
        error($sformatf("core %0d WbAck txn %0d matches no WriteBack or Evict", core, txn));
        return;
      end
      la = releases[core][int'(txn)];
      releases[core].delete(int'(txn));
      line(la).release_pending[core] = 0;
      line(la).gave_up[core] = cycle;
      if (status != CL2_STATUS_OKAY) error($sformatf("core %0d WbAck %h status %0d", core, la, status));
    endfunction

    // MEMORY SIDE
    // Fill read accepted on AR. A line that some L1 holds must be in the L2,
    // so a fill for it breaks inclusion.
    function line_data_t mem_read(line_t la);
      cl2_line_record record = line(la);
      stat_fills++;
      foreach (record.holder[c])
        if (record.holder[c] != MESI_I)
          error($sformatf("fill AR for %h while core %0d holds it %s (inclusion)", la, c, record.holder[c].name()));
      if (record.writes_outstanding > 0) error($sformatf("fill AR for %h while its write awaits B", la));
      return memory_value(la);
    endfunction

    function void fill_error(line_t la);
      cl2_line_record record = line(la);
      record.fill_errors++;
    endfunction

    function void mem_write_address(line_t la);
      cl2_line_record record = line(la);
      if (record.writes_outstanding > 0) error($sformatf("AW for %h while its previous write awaits B", la));
      record.writes_outstanding++;
    endfunction

    // Last W beat accepted. A write to memory means the L2 gives the line
    // up, so every remaining holder must be back-invalidated soon after.
    function void mem_write(line_t la, line_data_t data);
      cl2_line_record record = line(la);
      bit dirty_above = 0;
      bit at_clean = 0;
      stat_mem_writes++;
      memory[la] = data;
      foreach (record.holder[c]) begin
        if (record.holder[c] == MESI_M || record.release_pending[c]) dirty_above = 1;
        if (record.holder[c] != MESI_I && !record.backinv_due[c] && !cleaning.exists(la)) begin
          record.backinv_due[c] = 1;
          record.backinv_since[c] = cycle;
        end
      end
      // The first write under a clean may carry the line as it was at the
      // command, because an AMO or I/O write that arrives later can change
      // the L2 copy before the clean's W beats leave.
      if (clean_data.exists(la) && !clean_wrote.exists(la)) begin
        clean_wrote[la] = 1;
        at_clean = data == clean_data[la] && data != record.latest;
      end
      if (!dirty_above && !at_clean) amo_observe(la, data, null, $sformatf("memory write %h", la));
      if (!dirty_above && !at_clean && data != record.latest)
        error($sformatf("memory write %h data %h, latest %h", la, data, record.latest));
    endfunction

    function void mem_write_response(line_t la);
      cl2_line_record record = line(la);
      if (record.writes_outstanding == 0) error($sformatf("B for %h without a write", la));
      else record.writes_outstanding--;
    endfunction

    // MAINTENANCE
    // A clean writes its line to memory and leaves every L1 copy in place,
    // so a memory write of a line under a clean asks for no
    // back-invalidation. The test names the lines a clean may reach.
    int cleaning[line_t];
    line_data_t clean_data[line_t];  // the line at the first clean_begin
    bit clean_wrote[line_t];

    function void clean_begin(line_t la);
      if (!cleaning.exists(la)) begin
        clean_data[la] = line(la).latest;
        clean_wrote.delete(la);
      end
      cleaning[la] = cleaning.exists(la) ? cleaning[la] + 1 : 1;
    endfunction

    function void clean_end(line_t la);
      if (!cleaning.exists(la)) return;
      cleaning[la] = cleaning[la] - 1;
      if (cleaning[la] == 0) begin
        cleaning.delete(la);
        clean_data.delete(la);
        clean_wrote.delete(la);
      end
    endfunction

    // PERIODIC AND FINAL CHECKS
    function void tick(longint now);
      cycle = now;
    endfunction

    function void check_backinv(bit final_check);
      foreach (lines[la])
        foreach (lines[la].backinv_due[c])
          if (lines[la].backinv_due[c] &&
              (final_check || cycle - lines[la].backinv_since[c] > backinv_limit))
            error($sformatf("core %0d still holds %h after its memory write at %0d (inclusion)", c, la,
                            lines[la].backinv_since[c]));
    endfunction

    function int pending();
      int count = 0;
      foreach (outstanding[c]) count += outstanding[c].num();
      foreach (releases[c]) count += releases[c].num();
      return count;
    endfunction

    function void final_check();
      foreach (outstanding[c])
        foreach (outstanding[c][t])
          error($sformatf("core %0d txn %0d %s %h never answered", c, t, req_name(outstanding[c][t].opcode),
                          outstanding[c][t].line));
      foreach (releases[c])
        foreach (releases[c][t]) error($sformatf("core %0d release txn %0d of %h never got WbAck", c, t, releases[c][t]));
      check_backinv(1);
    endfunction

    // Reset of the block: its content is lost and memory is what remains
    function void reset();
      lines.delete();
      foreach (outstanding[c]) outstanding[c].delete();
      foreach (releases[c]) releases[c].delete();
      amo_lines.delete();
      ecc_bad.delete();
      io_open.delete();
      io_versions.delete();
      io_reads_open.delete();
      cleaning.delete();
      foreach (port_snoops[c]) port_drop(c);
    endfunction

    function void report();
      $display("MODEL grants DS=%0d DU=%0d UA=%0d WbAck=%0d AMO=%0d errgrants=%0d", stat_grants[0], stat_grants[1],
               stat_grants[2], stat_grants[3], stat_grants[4], stat_error_grants);
      $display("MODEL snoops=%0d snoopdata=%0d writebacks=%0d evicts=%0d fills=%0d memwrites=%0d loads=%0d stores=%0d",
               stat_snoops, stat_snoop_data, stat_writebacks, stat_evicts, stat_fills, stat_mem_writes, stat_loads,
               stat_stores);
      $display("MODEL races: snoop_crossing_release=%0d upgrade_lost=%0d shared_without_holder=%0d (chain %0d, copy gone %0d)",
               stat_snoop_crossing, stat_upgrade_lost, stat_shared_uncached, stat_shared_chain, stat_shared_lost);
      if (strays_sent() > 0)
        $display("MODEL strays I=%0d S=%0d IData=%0d SData=%0d absent_bank=%0d early=%0d (within 16 cycles %0d) answering=%0d (other line %0d)",
                 stat_strays[0], stat_strays[1], stat_strays[2], stat_strays[3], stat_strays_absent_bank,
                 stat_strays_early, stat_strays_early_near, stat_strays_answering, stat_strays_answering_other_line);
    endfunction

    // FAR ATOMICS
    // With amo_checks set, every AMO is followed from its REQ to its
    // AmoResult. The bank orders the AMOs of a line but the testbench sees
    // only their results and the copies of the line that later grants and
    // memory writes carry, so each word keeps every history that fits what
    // has been seen so far, and each new observation keeps the histories it
    // fits.
    bit amo_checks;
    bit amo_unit;  // the build has the AMO unit
    bit amo_in_order;  // requests to a line take effect in REQ order
    int amo_guess_limit = 4096;
    int amo_ids;
    cl2_amo_line amo_lines[line_t];
    bit ecc_bad[line_t];  // the L2 copy has an uncorrectable word
    int stat_amo_okay;
    int stat_amo_bus_err;
    int stat_amo_ecc_err;
    int stat_amo_unsupp;
    int stat_amo_misaligned;
    int stat_amo_unclear;  // unknown operation on a misaligned address answered BUS_ERR
    int stat_amo_holders;  // AMOs that found the line in some L1
    int stat_ecc_err_grants;

    // RISC-V A-extension operation on the addressed bits of a word. Returns
    // the new word and, in old, the value the AmoResult carries.
    static function word_t amo_apply(bit [3:0] op, bit size, bit upper, word_t operand, word_t value,
                                     output word_t old);
      word_t a, b, result;
      if (size) begin
        a = value;
        b = operand;
      end else begin
        // Sign-extended 32-bit values compare and add as the 32-bit operation does
        a = {{32{value[upper*32+31]}}, value[upper*32+:32]};
        b = {{32{operand[31]}}, operand[31:0]};
      end
      old = a;
      case (op)
        CL2_AMO_SWAP: result = b;
        CL2_AMO_ADD: result = a + b;
        CL2_AMO_AND: result = a & b;
        CL2_AMO_OR: result = a | b;
        CL2_AMO_XOR: result = a ^ b;
        CL2_AMO_MIN: result = ($signed(a) < $signed(b)) ? a : b;
        CL2_AMO_MAX: result = ($signed(a) > $signed(b)) ? a : b;
        CL2_AMO_MINU: result = (a < b) ? a : b;
        default: result = (a > b) ? a : b;
      endcase
      if (size) return result;
      value[upper*32+:32] = result[31:0];
      return value;
    endfunction

    static function word_t amo_step(cl2_amo amo, word_t value, output word_t old);
      if (amo.io) begin
        old = value;
        for (int b = 0; b < 8; b++) if (amo.io_mask[b]) value[8*b+:8] = amo.io_data[8*b+:8];
        return value;
      end
      return amo_apply(amo.req.amo_op, amo.req.amo_size, amo.req.amo_offset[2], amo.req.amo_data, value, old);
    endfunction

    static function bit amo_misaligned(cl2_request req);
      return req.amo_size ? (req.amo_offset[2:0] != 0) : (req.amo_offset[1:0] != 0);
    endfunction

    static function bit issued_before(cl2_request first, cl2_request second);
      return first.cycle < second.cycle || (first.cycle == second.cycle && first.core < second.core);
    endfunction

    // An AMO that writes the line when it succeeds
    function bit amo_applies(cl2_amo amo);
      if (amo.io) return 1;
      return amo_unit && amo.req.amo_op <= CL2_AMO_MAXU && !amo_misaligned(amo.req);
    endfunction

    function void amo_request(cl2_request req);
      cl2_line_record record = line(req.line);
      cl2_amo amo = new();
      amo.id = amo_ids++;
      amo.req = req;
      foreach (record.holder[c]) amo.holders[c] = (record.holder[c] != MESI_I);
      if (amo.holders != 0) stat_amo_holders++;
      if (!amo_lines.exists(req.line)) begin
        cl2_amo_line state = new();
        for (int w = 0; w < WORDS; w++) begin
          cl2_amo_guess guess = new();
          guess.value = record.latest[w*64+:64];
          state.guesses[w].push_back(guess);
        end
        amo_lines[req.line] = state;
      end
      amo_lines[req.line].open.push_back(amo);
    endfunction

    function void amo_lost(int core, line_t la);
      if (!amo_lines.exists(la)) return;
      foreach (amo_lines[la].open[i]) amo_lines[la].open[i].lost[core] = 1;
    endfunction

    // While every history agrees on a word, only stores can have changed
    // it since, and they are in the latest value.
    function void amo_rebase(line_t la, int w);
      cl2_amo_line state = amo_lines[la];
      foreach (state.guesses[w][g]) if (state.guesses[w][g].value != state.guesses[w][0].value) return;
      foreach (state.guesses[w][g]) state.guesses[w][g].value = line(la).latest[w*64+:64];
    endfunction

    function bit amo_word_busy(cl2_amo_line state, int w);
      if (state.guesses[w].size() != 1 || state.guesses[w][0].applied.size() != 0) return 1;
      foreach (state.open[i]) if (state.open[i].word() == w && amo_applies(state.open[i])) return 1;
      return 0;
    endfunction

    // Extends a history by AMOs open on word w and not applied in it. An
    // extension is kept when the word ends equal to target or, with
    // result_of set, when result_of applied last returns target. With
    // amo_in_order the AMOs apply in REQ order, and with prior set exactly
    // those issued before it are applied.
    function void amo_extend(cl2_amo_line state, int w, cl2_amo_guess guess, word_t target, cl2_amo result_of,
                             cl2_request prior, ref cl2_amo_guess found[$], ref int nodes, input word_t mask = '1,
                             input bit any_old = 0);
      cl2_amo pool[$];
      cl2_amo_guess frontier[$];
      if (amo_in_order && prior != null)
        foreach (guess.applied[i]) if (!issued_before(guess.applied[i].req, prior)) return;
      foreach (state.open[i]) begin
        cl2_amo amo = state.open[i];
        if (amo == result_of || amo.word() != w || !amo_applies(amo) || guess.find(amo) >= 0) continue;
        if (amo_in_order && prior != null && !issued_before(amo.req, prior)) continue;
        pool.push_back(amo);
      end
      if (pool.size() > 64) begin
        error($sformatf("%0d AMOs open on one word, more than the model follows", pool.size()));
        return;
      end
      begin
        cl2_amo_guess start = guess.copy();
        start.used = 0;
        start.count = 0;
        frontier.push_back(start);
      end
      while (frontier.size() > 0) begin
        cl2_amo_guess node = frontier.pop_back();
        bit accept;
        word_t old;
        nodes++;
        if (nodes > 64 * amo_guess_limit) return;
        if (result_of == null) begin
          accept = ((node.value ^ target) & mask) == 0;
          if (amo_in_order && prior != null && node.count != pool.size()) accept = 0;
          if (accept) found.push_back(node);
        end else begin
          word_t after = amo_step(result_of, node.value, old);
          accept = any_old || (old == target);
          if (amo_in_order && node.count != pool.size()) accept = 0;
          if (!io_ready(state, node, result_of)) accept = 0;
          if (accept) begin
            cl2_amo_guess done = node.copy();
            done.trail.push_back(node.value);
            done.value = after;
            found.push_back(done);
          end
        end
        foreach (pool[i]) begin
          cl2_amo_guess child;
          if (node.used[i]) continue;
          if (amo_in_order && i != node.count) continue;
          if (!io_ready(state, node, pool[i])) continue;
          child = node.copy();
          child.trail.push_back(node.value);
          child.value = amo_step(pool[i], node.value, old);
          child.applied.push_back(pool[i]);
          child.old.push_back(old);
          child.used[i] = 1;
          child.count++;
          frontier.push_back(child);
        end
        // In order, an AMO that may have failed can also be passed over
        if (amo_in_order && node.count < pool.size() && amo_may_fail(pool[node.count])) begin
          cl2_amo_guess child = node.copy();
          child.used[node.count] = 1;
          child.count++;
          frontier.push_back(child);
        end
      end
    endfunction

    // A fill failed or the line holds an uncorrectable word since the REQ
    function bit amo_may_fail(cl2_amo amo);
      return line(amo.req.line).fill_errors > amo.req.fill_errors_at_issue || ecc_bad.exists(amo.req.line);
    endfunction

    // Keeps the distinct histories found for word w
    function void amo_settle(line_t la, int w, cl2_amo_guess found[$], int nodes);
      cl2_amo_line state = amo_lines[la];
      bit seen[string];
      state.guesses[w].delete();
      foreach (found[i]) begin
        string key;
        if (io_versions.exists(la)) begin
          foreach (found[i].trail[t]) io_version(la, w, found[i].trail[t]);
          io_version(la, w, found[i].value);
        end
        found[i].trail.delete();
        key = found[i].key();
        if (seen.exists(key)) continue;
        seen[key] = 1;
        state.guesses[w].push_back(found[i]);
      end
      if (state.guesses[w].size() > amo_guess_limit || nodes > 64 * amo_guess_limit)
        error($sformatf("line %h word %0d: AMO histories beyond the model's limit", la, w));
      amo_agree(la, w);
    endfunction

    // Drops the record of a line once nothing about it is open
    function void amo_tidy(line_t la);
      cl2_amo_line state = amo_lines[la];
      if (state.open.size() != 0) return;
      for (int w = 0; w < WORDS; w++) if (amo_word_busy(state, w)) return;
      amo_lines.delete(la);
    endfunction

    // A whole copy of the line seen in a grant or a memory write
    function void amo_observe(line_t la, line_data_t data, cl2_request by, string where);
      cl2_amo_line state;
      if (!amo_checks || !amo_lines.exists(la)) return;
      state = amo_lines[la];
      for (int w = 0; w < WORDS; w++) begin
        cl2_amo_guess found[$];
        int nodes = 0;
        if (!amo_word_busy(state, w)) continue;
        amo_rebase(la, w);
        foreach (state.guesses[w][g]) amo_extend(state, w, state.guesses[w][g], data[w*64+:64], null, by, found, nodes);
        if (found.size() == 0) begin
          error({where, $sformatf(" word %0d %h fits no order of the AMOs in flight (%h before them)", w,
                                  data[w*64+:64], state.guesses[w][0].value)});
          continue;
        end
        amo_settle(la, w, found, nodes);
      end
      amo_tidy(la);
    endfunction

    function cl2_amo amo_find(cl2_request req);
      if (!amo_lines.exists(req.line)) return null;
      foreach (amo_lines[req.line].open[i]) if (amo_lines[req.line].open[i].req == req) return amo_lines[req.line].open[i];
      return null;
    endfunction

    function void amo_close(cl2_amo amo);
      cl2_amo_line state = amo_lines[amo.req.line];
      foreach (state.open[i])
        if (state.open[i] == amo) begin
          state.open.delete(i);
          break;
        end
      amo_tidy(amo.req.line);
    endfunction

    // An AMO that wrote nothing
    function void amo_drop(cl2_amo amo, string where);
      cl2_amo_line state = amo_lines[amo.req.line];
      int w = amo.word();
      cl2_amo_guess kept[$];
      amo_rebase(amo.req.line, w);
      foreach (state.guesses[w][g]) if (state.guesses[w][g].find(amo) < 0) kept.push_back(state.guesses[w][g]);
      if (kept.size() == 0) error({where, " (a grant or memory write already showed its effect)"});
      else begin
        state.guesses[w] = kept;
        amo_agree(amo.req.line, w);
      end
    endfunction

    // While an L1 holds the line no AMO or I/O write can take effect, so one
    // that is answered then must already have taken effect before the grant
    function bit amo_frozen(line_t la);
      return holders(la) > 0;
    endfunction

    // Once every history of a word agrees, its value is the latest one
    function void amo_agree(line_t la, int w);
      cl2_amo_line state = amo_lines[la];
      foreach (state.guesses[w][g]) if (state.guesses[w][g].value != state.guesses[w][0].value) return;
      if (state.guesses[w].size() > 0) line(la).latest[w*64+:64] = state.guesses[w][0].value;
    endfunction

    function void amo_result(cl2_amo amo, cl2_response rsp, string where);
      cl2_amo_line state = amo_lines[amo.req.line];
      int w = amo.word();
      word_t returned = rsp.data[rsp.first_half*256+:64];
      word_t expected;
      cl2_amo_guess found[$];
      int nodes = 0;
      if (rsp.data[rsp.first_half*256+64+:192] != 0) error({where, " (AmoResult data above bit 63 not zero)"});
      amo_rebase(amo.req.line, w);
      void'(amo_step(amo, state.guesses[w][0].value, expected));
      foreach (state.guesses[w][g]) begin
        cl2_amo_guess guess = state.guesses[w][g];
        int index = guess.find(amo);
        if (index >= 0) begin
          if (guess.old[index] == returned) begin
            cl2_amo_guess kept = guess.copy();
            kept.applied.delete(index);
            kept.old.delete(index);
            found.push_back(kept);
          end
        end else if (!amo_frozen(amo.req.line)) amo_extend(state, w, guess, returned, amo, amo.req, found, nodes);
      end
      if (found.size() == 0) begin
        error({where, $sformatf(" old value %h fits no allowed order of the AMOs in flight (%h applied alone, operand %h)",
                                returned, expected, amo.req.amo_data)});
        return;
      end
      amo_settle(amo.req.line, w, found, nodes);
    endfunction

    function mesi_t amo_response(cl2_request req, cl2_response rsp, string where);
      cl2_amo amo = amo_find(req);
      cl2_line_record record = line(req.line);
      where = {where, $sformatf(" op %0d size %0d offset %0d", req.amo_op, req.amo_size, req.amo_offset)};
      if (amo == null) begin
        error({where, " (AMO not recorded at its REQ)"});
        return MESI_I;
      end
      if (!req.amo_offset_set) error({where, " (byte offset of the AMO never recorded)"});
      if (rsp.opcode != CL2_RSP_AMO_RESULT) begin
        error({where, " (AMO needs AmoResult)"});
        amo_drop(amo, where);
      end else if (!amo_unit || req.amo_op > CL2_AMO_MAXU) begin
        if (rsp.status == CL2_STATUS_UNSUPP) stat_amo_unsupp++;
        else if (amo_unit && amo_misaligned(req) && rsp.status == CL2_STATUS_BUS_ERR) stat_amo_unclear++;
        else error({where, " (UNSUPP expected)"});
      end else if (amo_misaligned(req)) begin
        if (rsp.status != CL2_STATUS_BUS_ERR) error({where, " (misaligned, BUS_ERR expected)"});
        stat_amo_misaligned++;
      end else begin
        case (rsp.status)
          CL2_STATUS_OKAY: begin
            stat_amo_okay++;
            amo_result(amo, rsp, where);
          end
          CL2_STATUS_BUS_ERR: begin
            stat_amo_bus_err++;
            if (record.fill_errors <= req.fill_errors_at_issue)
              error({where, " (bus error without a failed fill since the request)"});
            amo_drop(amo, where);
          end
          CL2_STATUS_ECC_ERR: begin
            stat_amo_ecc_err++;
            if (!ecc_bad.exists(req.line)) error({where, " (ECC_ERR on a line with no uncorrectable word)"});
            amo_drop(amo, where);
          end
          default: begin
            error({where, " (unexpected status)"});
            amo_drop(amo, where);
          end
        endcase
        // Every L1 copy is invalidated before the line is read
        if (rsp.status inside {CL2_STATUS_OKAY, CL2_STATUS_ECC_ERR}) begin
          if (record.holder[req.core] != MESI_I)
            error({where, $sformatf(" (requester still holds the line %s)", record.holder[req.core].name())});
          foreach (amo.holders[c])
            if (amo.holders[c] && !amo.lost[c]) error({where, $sformatf(" (core %0d kept its copy)", c)});
        end
      end
      amo_close(amo);
      return MESI_I;
    endfunction

    // Grant with ECC_ERR, accepted for a line given an uncorrectable word
    function bit ecc_response(cl2_request req, cl2_response rsp);
      if (!ecc_bad.exists(req.line) || rsp.opcode == CL2_RSP_UPGRADE_ACK) return 0;
      stat_ecc_err_grants++;
      stat_error_grants++;
      return 1;
    endfunction

    function void amo_report();
      $display("MODEL AMO okay=%0d bus_err=%0d ecc_err=%0d unsupp=%0d misaligned=%0d unclear=%0d with_holders=%0d", stat_amo_okay,
               stat_amo_bus_err, stat_amo_ecc_err, stat_amo_unsupp, stat_amo_misaligned, stat_amo_unclear, stat_amo_holders);
      if (stat_ecc_err_grants > 0) $display("MODEL ECC_ERR grants=%0d", stat_ecc_err_grants);
    endfunction

    // I/O PORT
    // An I/O write burst becomes one AMO-like record per line word it
    // strobes. It may take effect at any time from its data to its B, and
    // after the older bursts of its AWID on the same word. At an OKAY B it
    // must have taken effect. A read must return, for each byte, a value the
    // word held from its AR on.
    int io_bursts;
    cl2_amo io_open[int][$];  // records of a write burst, by burst number
    int stat_io_words_written;
    int stat_io_read_words;
    int stat_io_read_guesses;  // reads matched only by a write or AMO still open

    class cl2_io_version;
      longint cycle;
      word_t value;
    endclass
    cl2_io_version io_versions[line_t][WORDS][$];
    int io_reads_open[line_t];  // I/O reads past their AR and not yet done

    function bit io_ready(cl2_amo_line state, cl2_amo_guess node, cl2_amo amo);
      if (!amo.io) return 1;
      foreach (state.open[i]) begin
        cl2_amo other = state.open[i];
        if (other.io && other.io_id == amo.io_id && other.io_burst < amo.io_burst && other.io_word == amo.io_word &&
            node.find(other) < 0)
          return 0;
      end
      return 1;
    endfunction

    function int io_write_begin();
      return io_bursts++;
    endfunction

    // The strobed bytes of one line of a write burst, once all its beats are in
    function void io_write_line(int burst, bit [5:0] id, line_t la, line_data_t data, bit [63:0] strobes);
      cl2_line_record record = line(la);
      for (int w = 0; w < WORDS; w++) begin
        cl2_amo piece;
        if (strobes[w*8+:8] == 0) continue;
        piece = new();
        piece.id = amo_ids++;
        piece.req = new();
        piece.req.core = CL2_NCORE;
        piece.req.line = la;
        piece.req.cycle = cycle;
        piece.req.fill_errors_at_issue = record.fill_errors;
        piece.io = 1;
        piece.io_word = w;
        piece.io_mask = strobes[w*8+:8];
        piece.io_data = data[w*64+:64];
        piece.io_burst = burst;
        piece.io_id = id;
        foreach (record.holder[c]) piece.holders[c] = (record.holder[c] != MESI_I);
        if (!amo_lines.exists(la)) begin
          cl2_amo_line state = new();
          for (int v = 0; v < WORDS; v++) begin
            cl2_amo_guess guess = new();
            guess.value = record.latest[v*64+:64];
            state.guesses[v].push_back(guess);
          end
          amo_lines[la] = state;
        end
        amo_lines[la].open.push_back(piece);
        io_open[burst].push_back(piece);
      end
    endfunction

    // B of a write burst. With OKAY every word took effect and every L1
    // copy was given up first. With an error, a line whose fill failed or
    // that holds an uncorrectable word may have been left unchanged, and
    // every other line took its write.
    function void io_write_done(int burst, bit okay, string where);
      cl2_amo uncertain[$];
      cl2_amo written[$];
      if (!io_open.exists(burst)) return;
      foreach (io_open[burst][i])
        if (!okay && amo_may_fail(io_open[burst][i])) uncertain.push_back(io_open[burst][i]);
        else written.push_back(io_open[burst][i]);
      io_open[burst] = written;
      io_force(burst, where);
      foreach (uncertain[i]) io_either(uncertain[i]);
      io_open.delete(burst);
    endfunction

    // A write that took effect before its B or never will
    function void io_either(cl2_amo piece);
      line_t la = piece.req.line;
      cl2_amo_line state = amo_lines[la];
      int w = piece.io_word;
      cl2_amo_guess found[$];
      int nodes = 0;
      amo_rebase(la, w);
      foreach (state.guesses[w][g]) begin
        cl2_amo_guess kept = state.guesses[w][g].copy();
        int index = kept.find(piece);
        if (index >= 0) begin
          kept.applied.delete(index);
          kept.old.delete(index);
        end
        found.push_back(kept);
        if (index < 0 && !amo_frozen(la)) amo_extend(state, w, state.guesses[w][g], 0, piece, null, found, nodes, '1, 1);
      end
      amo_settle(la, w, found, nodes);
      amo_close(piece);
    endfunction

    // A write burst known to have left its lines unchanged
    function void io_write_failed(int burst, string where);
      if (!io_open.exists(burst)) return;
      foreach (io_open[burst][i]) begin
        amo_drop(io_open[burst][i], where);
        amo_close(io_open[burst][i]);
      end
      io_open.delete(burst);
    endfunction

    function void io_force(int burst, string where);
      foreach (io_open[burst][i]) begin
        cl2_amo piece = io_open[burst][i];
        line_t la = piece.req.line;
        cl2_amo_line state = amo_lines[la];
        int w = piece.io_word;
        cl2_amo_guess found[$];
        int nodes = 0;
        stat_io_words_written++;
        amo_rebase(la, w);
        foreach (state.guesses[w][g]) begin
          if (state.guesses[w][g].find(piece) >= 0) begin
            cl2_amo_guess kept = state.guesses[w][g].copy();
            int index = kept.find(piece);
            kept.applied.delete(index);
            kept.old.delete(index);
            found.push_back(kept);
          end else if (!amo_frozen(la)) amo_extend(state, w, state.guesses[w][g], 0, piece, null, found, nodes, '1, 1);
        end
        if (found.size() == 0) error($sformatf("%s: line %h word %0d cannot take its write", where, la, w));
        else amo_settle(la, w, found, nodes);
        foreach (piece.holders[c])
          if (piece.holders[c] && !piece.lost[c])
            error($sformatf("%s: core %0d kept line %h through an I/O write", where, c, la));
        amo_close(piece);
      end
    endfunction

    // Values a word may show now: the latest one, or every history's
    function void io_record(line_t la);
      for (int w = 0; w < WORDS; w++) begin
        word_t values[$];
        if (amo_lines.exists(la) && amo_word_busy(amo_lines[la], w)) begin
          amo_rebase(la, w);
          foreach (amo_lines[la].guesses[w][g]) values.push_back(amo_lines[la].guesses[w][g].value);
        end
        else values.push_back(line(la).latest[w*64+:64]);
        foreach (values[v]) io_version(la, w, values[v]);
      end
    endfunction

    function void io_version(line_t la, int w, word_t value);
      foreach (io_versions[la][w][i])
        if (io_versions[la][w][i].value == value) begin
          io_versions[la][w][i].cycle = cycle;
          return;
        end
      begin
        cl2_io_version version = new();
        version.cycle = cycle;
        version.value = value;
        io_versions[la][w].push_back(version);
      end
    endfunction

    // Drops the values no read open since the given cycle can show
    function void io_forget(line_t la, longint since);
      for (int w = 0; w < WORDS; w++)
        for (int i = io_versions[la][w].size() - 1; i >= 0; i--)
          if (io_versions[la][w][i].cycle < since) io_versions[la][w].delete(i);
    endfunction

    // Bytes of a word read by the I/O port for a read whose AR was at since
    function void io_read_word(line_t la, int w, bit [7:0] bytes, word_t value, longint since, string where);
      word_t mask = 0;
      bit match = 0;
      for (int b = 0; b < 8; b++) if (bytes[b]) mask[8*b+:8] = 8'hFF;
      stat_io_read_words++;
      io_record(la);
      foreach (io_versions[la][w][i])
        if (io_versions[la][w][i].cycle >= since && ((io_versions[la][w][i].value ^ value) & mask) == 0) match = 1;
      if (!match && amo_lines.exists(la)) begin
        cl2_amo_guess found[$];
        int nodes = 0;
        foreach (amo_lines[la].guesses[w][g])
          amo_extend(amo_lines[la], w, amo_lines[la].guesses[w][g], value, null, null, found, nodes, mask);
        match = found.size() > 0;
        stat_io_read_guesses += match;
      end
      if (!match)
        error($sformatf("%s: line %h word %0d bytes %b read %h, latest %h", where, la, w, bytes, value & mask,
                        line(la).latest[w*64+:64] & mask));
    endfunction

    function void io_report();
      $display("MODEL I/O words written %0d, words read %0d (%0d matched a write or AMO in flight)",
               stat_io_words_written, stat_io_read_words, stat_io_read_guesses);
    endfunction
  endclass

  // L2 ARRAY VIEW
  // The top-level inclusion checker copies the valid ways of a bank's tag
  // and directory arrays here at the clock edge after its capture flag is
  // set, and clears the flag when the copy is done.
  class cl2_l2_way;
    int bank;
    int set;
    int way;
    longint tag;
    bit [CL2_DIR_W-1:0] dir;
  endclass

  class cl2_l2_view;
    bit bound;  // set at time zero by a bound checker
    bit capture[4];
    cl2_l2_way ways[$];

    function void add(int bank, int set, int way, longint tag, bit [CL2_DIR_W-1:0] dir);
      cl2_l2_way entry = new();
      entry.bank = bank;
      entry.set = set;
      entry.way = way;
      entry.tag = tag;
      entry.dir = dir;
      ways.push_back(entry);
    endfunction

    function bit busy();
      foreach (capture[b]) if (capture[b]) return 1;
      return 0;
    endfunction
  endclass

  cl2_l2_view l2_view = new();

  // INVARIANT CHECKER
  // Runs every cycle on the L1 states that the agents really hold, next to
  // the reference model, and observes the three invariants as follows.
  //
  // Single writer or several readers: the agents report every line whose
  // state changed in the cycle, and the states of all cores for that line
  // are compared. An agent changes state when it sends a snoop response or a
  // WriteBack/Evict and when the last beat of a grant arrives, so the check
  // is never weaker than what the L2 can see.
  //
  // Latest write: every load is compared with the model's latest value of
  // the word, and every grant's data with the model's latest line value.
  //
  // Inclusion: between quiescent points it is inferred from the memory
  // port. A fill AR for a line that some L1 holds means the L2 lost a line
  // an L1 still has. A memory write for a line means the L2 gives it up, so
  // every L1 that holds it then must receive a SnpInvalidate within a bound,
  // and must not receive a grant for it first. The directory half is checked
  // through snoops: a snoop to a core that holds no copy, other than the one
  // snoop that its last WriteBack or Evict may have overtaken, or a SnpShared
  // to a sharer, means the directory disagrees with the L1s. At quiescent
  // points and at the end of a top-level test the design's tag and
  // directory arrays are read (cl2_l2_view) and compared with the L1 states
  // entry by entry.
  class cl2_invariant_checker;
    cl2_ref_model model;
    line_t touched[$];
    int checks;

    function new(cl2_ref_model model);
      this.model = model;
    endfunction

    function void touch(line_t la);
      touched.push_back(la);
    endfunction

    function void check(line_t la, mesi_t states[CL2_NCORE]);
      int owner_count = 0;
      int holder_count = 0;
      checks++;
      foreach (states[c]) begin
        if (states[c] != MESI_I) holder_count++;
        if (states[c] inside {MESI_E, MESI_M}) owner_count++;
        if (states[c] != model.holder_state(c, la))
          model.error($sformatf("core %0d holds %h in %s, model expects %s", c, la, states[c].name(),
                                model.holder_state(c, la).name()));
      end
      if (owner_count > 1 || (owner_count == 1 && holder_count > 1))
        model.error($sformatf("line %h held by %0d cores with %0d in E or M (single writer)", la, holder_count,
                              owner_count));
    endfunction
  endclass

endpackage
