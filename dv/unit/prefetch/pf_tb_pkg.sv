package pf_tb_pkg;

  localparam int NCORE = 8;
  localparam int PAGE_LINES = 64;
  localparam int ENTRIES = 4;  // regions per core
  localparam int MISS_QUEUE = 4;  // training queue per core
  localparam int FILTER = 8;  // recent lines per bank
  localparam int STREAM_AHEAD = 4;
  localparam int STREAM_BEHIND = 3;
  localparam int CONF_MAX = 3;

  typedef longint unsigned line_t;
  typedef line_t line_t_q[$];

  // BANK HASH
  // Written from the table in the interface document, not from the RTL.
  class pf_geom;
    int banks;
    int set_bits;

    function new(int banks, int sets);
      this.banks = banks;
      this.set_bits = $clog2(sets);
    endfunction

    function int bank_of(line_t line);
      case (banks)
        1: return 0;
        2: return int'((line & 1) ^ ((line >> (set_bits + 1)) & 1));
        default: return int'((line & 3) ^ ((line >> (set_bits + 2)) & 3));
      endcase
    endfunction
  endclass

  // ONE REGION OF THE REFERENCE
  class pf_region;
    bit valid;
    line_t page;
    int last;
    int stride;
    int conf;
    int ahead;  // strides past the last miss already requested
    longint used;

    function pf_region copy();
      pf_region r = new();
      r.valid  = valid;
      r.page   = page;
      r.last   = last;
      r.stride = stride;
      r.conf   = conf;
      r.ahead  = ahead;
      r.used   = used;
      return r;
    endfunction
  endclass

  // DETECTOR OF ONE CORE
  // The training rule of the architecture document, one miss at a time.
  class pf_core_ref;
    pf_region region[ENTRIES];
    int queued;
    int degree = 4;
    int distance = 2;
    longint clock;
    line_t lines[$];  // requested lines, oldest first

    // statistics
    int allocs;
    int restrides;
    int triggers;
    int ignored;
    int dropped_misses;

    function new();
      foreach (region[i]) region[i] = new();
    endfunction

    function void clear();
      foreach (region[i]) region[i] = new();
      queued = 0;
    endfunction

    function pf_core_ref copy();
      pf_core_ref c = new();
      foreach (region[i]) c.region[i] = region[i].copy();
      c.queued = queued;
      c.degree = degree;
      c.distance = distance;
      c.clock = clock;
      return c;
    endfunction

    static function int sign(int v);
      return (v < 0) ? -1 : 1;
    endfunction

    static function int magnitude(int v);
      return (v < 0) ? -v : v;
    endfunction

    function pf_region find(line_t page);
      foreach (region[i]) if (region[i].valid && region[i].page == page) return region[i];
      return null;
    endfunction

    function pf_region victim();
      pf_region oldest;
      foreach (region[i]) if (!region[i].valid) return region[i];
      oldest = region[0];
      foreach (region[i]) if (region[i].used < oldest.used) oldest = region[i];
      return oldest;
    endfunction

    // Lines distance .. distance + degree - 1 strides past the miss, less
    // those already requested, up to the page boundary.
    function void request_window(pf_region r);
      int x = (distance == 0) ? 1 : distance;
      int d = (degree == 0) ? 1 : degree;
      for (int k = x; k <= x + d - 1; k++) begin
        int offset = r.last + r.stride * k;
        if (k <= r.ahead) continue;
        if (offset < 0 || offset >= PAGE_LINES) break;
        lines.push_back(r.page * PAGE_LINES + line_t'(offset));
      end
      r.ahead = x + d - 1;
      triggers++;
    endfunction

    function void train(line_t line);
      line_t page = line / PAGE_LINES;
      int offset = int'(line % PAGE_LINES);
      pf_region r = find(page);
      int delta;
      bit stream;
      int steps;

      clock++;
      if (r == null) begin
        r = victim();
        r.valid = 1;
        r.page = page;
        r.last = offset;
        r.stride = 0;
        r.conf = 0;
        r.ahead = 0;
        r.used = clock;
        allocs++;
        return;
      end
      r.used = clock;

      delta  = offset - r.last;
      stream = magnitude(r.stride) == 1 && r.conf > 0;
      if (delta == 0) begin
        ignored++;
        return;
      end
      if (stream && sign(delta) != sign(r.stride) && magnitude(delta) <= STREAM_BEHIND) begin
        ignored++;
        return;
      end

      if (delta == r.stride || (stream && sign(
              delta
          ) == sign(
              r.stride
          ) && magnitude(
              delta
          ) <= STREAM_AHEAD)) begin
        steps  = (magnitude(r.stride) == 1) ? magnitude(delta) : 1;
        r.last = offset;
        if (r.conf < CONF_MAX) r.conf++;
        r.ahead = (r.ahead > steps) ? r.ahead - steps : 0;
        if (magnitude(r.stride) == 1 || r.conf >= 2) request_window(r);
        return;
      end

      r.stride = delta;
      r.conf   = 0;
      r.last   = offset;
      r.ahead  = 0;
      restrides++;
    endfunction

    // Misses of this core reported in one cycle, in bank order. The queue
    // gives one to training every cycle and drops what does not fit.
    function void cycle(line_t misses[$]);
      int pop = (queued > 0) ? 1 : 0;
      int room = MISS_QUEUE - queued + pop;
      int taken = 0;
      foreach (misses[i]) begin
        if (taken < room) begin
          train(misses[i]);
          taken++;
        end else begin
          dropped_misses++;
        end
      end
      queued = queued - pop + taken;
    endfunction

    // True when the miss would request lines, for stimulus that must not.
    function bit would_trigger(line_t line);
      pf_core_ref trial = copy();
      trial.train(line);
      return trial.triggers != 0;
    endfunction
  endclass

  // SCOREBOARD
  // The model's lines of one core and page must leave that core's generator
  // in order. A line may only go missing with its whole window when the
  // generator's job slots are full, or when the core is disabled. Toward a
  // bank, a line may only be dropped when the queue is full or the line is
  // among the last lines queued there, and the grants follow the queue.
  class pf_scoreboard;
    pf_geom geom;
    line_t pending[string][$];
    line_t queue_line[][$];
    int queue_core[][$];
    line_t queued_recent[][$];  // last lines queued per bank
    line_t granted_recent[][$];  // last lines granted per bank
    int queue_depth;
    bit trace;

    // statistics
    int requested;
    int taken;
    int granted;
    int job_dropped;
    int disabled;
    int full_dropped;
    int filtered;
    int full_bank[];
    int filtered_bank[];
    int granted_bank[];
    int granted_core[NCORE];
    line_t granted_lines[line_t];
    int errors;
    string first_error;

    function new(pf_geom geom, int queue_depth);
      this.geom = geom;
      this.queue_depth = queue_depth;
      trace = $test$plusargs("sb_trace");
      queue_line = new[geom.banks];
      queue_core = new[geom.banks];
      queued_recent = new[geom.banks];
      granted_recent = new[geom.banks];
      full_bank = new[geom.banks];
      filtered_bank = new[geom.banks];
      granted_bank = new[geom.banks];
    endfunction

    static function string key(int core, line_t line);
      return $sformatf("%0d/%0h", core, line / PAGE_LINES);
    endfunction

    function void error(string text);
      if (errors == 0) first_error = text;
      errors++;
      $display("SCOREBOARD: %s", text);
    endfunction

    static function bit holds(line_t q[$], line_t line);
      foreach (q[i]) if (q[i] == line) return 1;
      return 0;
    endfunction

    // model side
    function void add(int core, line_t line);
      pending[key(core, line)].push_back(line);
      requested++;
      if (trace) $display("SCOREBOARD: core %0d requests %h", core, line);
    endfunction

    // generator side
    function void take(int core, line_t line);
      string k = key(core, line);
      if (!pending.exists(k) || pending[k].size() == 0) begin
        error($sformatf("core %0d sent line %h the rule never asked for", core, line));
      end else if (pending[k][0] != line) begin
        error($sformatf(
              "core %0d sent line %h, the rule's next line of the page is %h",
              core,
              line,
              pending[k][0]
              ));
      end else begin
        void'(pending[k].pop_front());
        taken++;
      end
    endfunction

    // The dropped window follows the lines still held in the core's jobs
    // for the same page (skip), because the rule may ask for the same line
    // in an older window that is still being sent.
    function void drop_job(int core, line_t page, int start, int step, int count, int skip);
      for (int i = 0; i < count; i++) begin
        int offset = start + i * step;
        line_t line = page * PAGE_LINES + line_t'(offset);
        string k = key(core, line);
        if (offset < 0 || offset >= PAGE_LINES) break;
        if (!pending.exists(k) || pending[k].size() <= skip || pending[k][skip] != line) begin
          error($sformatf(
                "core %0d dropped a job with line %h that is not the rule's next line after %0d held",
                core,
                line,
                skip
                ));
          return;
        end
        if (trace) $display("SCOREBOARD: core %0d job slots full, line %h dropped", core, line);
        pending[k].delete(skip);
        job_dropped++;
      end
    endfunction

    // Lines of a job that are still in its page.
    static function int in_page(int offset, int step, int count);
      int n = 0;
      for (int i = 0; i < count; i++) begin
        if (offset + i * step < 0 || offset + i * step >= PAGE_LINES) break;
        n++;
      end
      return n;
    endfunction

    function void core_off(int core);
      string prefix = $sformatf("%0d/", core);
      foreach (pending[k]) begin
        if (k.substr(0, prefix.len() - 1) == prefix) begin
          disabled += pending[k].size();
          pending[k].delete();
        end
      end
    endfunction

    // bank side, a line after the filter and queue check
    function void issue(int bank, int core, line_t line, bit filter_hit, bit full);
      bit recent = holds(queued_recent[bank], line);
      if (geom.bank_of(line) != bank) error($sformatf("line %h sent to bank %0d", line, bank));
      if (filter_hit) begin
        if (!recent) error($sformatf("bank %0d filtered line %h not queued lately", bank, line));
        filtered++;
        filtered_bank[bank]++;
      end else if (recent) begin
        error($sformatf("bank %0d let line %h through the filter", bank, line));
      end else if (full) begin
        if (queue_line[bank].size() != queue_depth)
          error($sformatf(
                "bank %0d dropped line %h with %0d queued", bank, line, queue_line[bank].size()));
        full_dropped++;
        full_bank[bank]++;
        if (trace) $display("SCOREBOARD: bank %0d queue full, line %h dropped", bank, line);
      end else begin
        if (queue_line[bank].size() == queue_depth)
          error($sformatf("bank %0d queued line %h while full", bank, line));
        queue_line[bank].push_back(line);
        queue_core[bank].push_back(core);
        queued_recent[bank].push_back(line);
        if (queued_recent[bank].size() > FILTER) void'(queued_recent[bank].pop_front());
      end
    endfunction

    function void grant(int bank, int core, line_t line);
      if (queue_line[bank].size() == 0) begin
        error($sformatf("bank %0d granted line %h with nothing queued", bank, line));
        return;
      end
      if (queue_line[bank][0] != line || queue_core[bank][0] != core)
        error($sformatf(
              "bank %0d granted core %0d line %h, head is core %0d line %h",
              bank,
              core,
              line,
              queue_core[bank][0],
              queue_line[bank][0]
              ));
      if (holds(granted_recent[bank], line))
        error($sformatf("line %h sent twice within %0d prefetches of bank %0d", line, FILTER, bank
              ));
      granted_recent[bank].push_back(line);
      if (granted_recent[bank].size() > FILTER) void'(granted_recent[bank].pop_front());
      void'(queue_line[bank].pop_front());
      void'(queue_core[bank].pop_front());
      granted++;
      granted_bank[bank]++;
      granted_core[core]++;
      granted_lines[line] = 1;
    endfunction

    // Lines requested and neither sent, queued nor dropped with a reason.
    function int left();
      int n = 0;
      foreach (pending[k]) n += pending[k].size();
      foreach (queue_line[b]) n += queue_line[b].size();
      return n;
    endfunction

    function void reset();
      pending.delete();
      foreach (queue_line[b]) begin
        queue_line[b].delete();
        queue_core[b].delete();
        queued_recent[b].delete();
        granted_recent[b].delete();
      end
    endfunction
  endclass

endpackage
