// Snoop engine, one table entry per MSHR and per victim entry.
module cl2_snoop #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512
) (
    clk,
    rst_n,
    cfg_bank_id,
    pipe_p4_snp_new,
    pipe_p4_snp_idx,
    pipe_p4_snp_targets,
    pipe_p4_snp_opcode,
    pipe_p4_snp_line,
    pipe_p4_snp_close,
    pipe_p4_snp_close_idx,
    pipe_p4_snp_finish,
    pipe_p4_core,
    pipe_p2_snp_idx,
    pipe_p2_core,
    pipe_p3_snp_idx,
    pipe_p3_core,
    snp_match_p3,
    snp_inval_p3,
    snp_last_p3,
    snp_done_v,
    snp_done_idx,
    snp_query_line,
    trk_block,
    bank_snp_valid,
    bank_snp_core,
    bank_snp_opcode,
    bank_snp_addr,
    bank_snp_stag,
    xbar_snp_ready,
    snp_core_busy,
    snp_busy_line_flat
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

  // NEW SNOOP SET AND RESPONSES FROM P4
  input wire pipe_p4_snp_new;
  input wire [CL2_STAG_IDX_W-1:0] pipe_p4_snp_idx;
  input wire [CL2_NCORE-1:0] pipe_p4_snp_targets;
  input wire [CL2_SNP_OP_W-1:0] pipe_p4_snp_opcode;
  input wire [CL2_LA_W-1:0] pipe_p4_snp_line;
  input wire pipe_p4_snp_close;
  input wire [CL2_STAG_IDX_W-1:0] pipe_p4_snp_close_idx;
  input wire pipe_p4_snp_finish;  // the closing response completes the entry at P4
  input wire [CL2_CORE_W-1:0] pipe_p4_core;
  input wire [CL2_STAG_IDX_W-1:0] pipe_p2_snp_idx;
  input wire [CL2_CORE_W-1:0] pipe_p2_core;
  input wire [CL2_STAG_IDX_W-1:0] pipe_p3_snp_idx;
  input wire [CL2_CORE_W-1:0] pipe_p3_core;
  output reg snp_match_p3;  // the entry has a snoop outstanding to this core
  output reg snp_inval_p3;  // the entry snoops with SnpInvalidate
  output wire snp_last_p3;  // the entry waits for this core only

  // COMPLETION
  output wire snp_done_v;
  output wire [CL2_STAG_IDX_W-1:0] snp_done_idx;

  // TRACKER HOLD
  output wire [CL2_LA_W-1:0] snp_query_line;
  input wire [CL2_NCORE-1:0] trk_block;

  // SNOOP OUT
  output wire bank_snp_valid;
  output wire [CL2_CORE_W-1:0] bank_snp_core;
  output wire [CL2_SNP_OP_W-1:0] bank_snp_opcode;
  output wire [CL2_LA_W-1:0] bank_snp_addr;
  output wire [CL2_STAG_W-1:0] bank_snp_stag;
  input wire [CL2_NCORE-1:0] xbar_snp_ready;

  // STATE FOR CHECKERS
  output wire [CL2_NCORE-1:0] snp_core_busy;
  output wire [CL2_NCORE*CL2_LA_W-1:0] snp_busy_line_flat;

  localparam integer ENTRIES = CL2_MSHRS + CL2_VICTIMS;

  // TABLE
  reg     [       ENTRIES-1:0] valid_q;
  reg     [     CL2_NCORE-1:0] pending_q   [0:ENTRIES-1];
  reg     [     CL2_NCORE-1:0] outst_q     [0:ENTRIES-1];
  reg     [     CL2_NCORE-1:0] busy_q;
  reg     [       ENTRIES-1:0] inval_q;

  // CANDIDATE ENTRY
  // An entry with work for a core that is free and ready reads its line and
  // opcode from the table RAM, and its tracker hold is checked when they
  // arrive two cycles later.
  reg     [       ENTRIES-1:0] after_q;  // entries after the last pick
  reg                          pick_v;
  reg     [CL2_STAG_IDX_W-1:0] pick;
  reg     [       ENTRIES-1:0] after_next;
  reg                          read_q;
  reg     [CL2_STAG_IDX_W-1:0] read_idx_q;
  reg                          cand_q;
  reg     [CL2_STAG_IDX_W-1:0] cand_idx_q;
  integer                      e;
  integer                      c;
  integer                      o;

  // The pick is the first eligible entry after the last pick, or else the
  // first eligible entry. The ready inputs come late, so every core's own
  // first entry in that order and the order between any two cores' firsts
  // are found from flops, and ready only chooses among the cores. The first
  // entry over all ready cores is the earliest of their own firsts.
  //
  // The last pick is kept as a mask of the entries after it, and the prefix
  // ORs of a core's entries after the pick and of all its entries are built
  // side by side. Both keep the index compare and the pool select off the
  // long path through the pick.
  //
  // A busy core is left out where the cores are offered, not in its
  // entries, so each busy flop drives one gate instead of every entry. Only
  // offered cores take part in the order, so the two forms pick alike.
  reg [ENTRIES-1:0] cand[0:CL2_NCORE-1];  // entries with work for the core
  reg [ENTRIES-1:0] upper;
  reg [ENTRIES-1:0] upper_reach;
  reg [ENTRIES-1:0] cand_reach;
  reg [ENTRIES-1:0] pool[0:CL2_NCORE-1];
  reg [ENTRIES-1:0] from_first[0:CL2_NCORE-1];  // entries at or above the first
  reg [ENTRIES-1:0] past_first[0:CL2_NCORE-1];  // entries above the first
  reg [ENTRIES-1:0] first_hot;
  reg [CL2_STAG_IDX_W-1:0] first_idx[0:CL2_NCORE-1];
  reg [CL2_NCORE-1:0] has_cand;
  reg [CL2_NCORE-1:0] in_upper;  // the core's first lies after the last pick
  reg [CL2_NCORE-1:0] not_after[0:CL2_NCORE-1];  // bit o: the first of o is not earlier
  reg [CL2_NCORE-1:0] offered;
  reg [CL2_NCORE-1:0] winner;
  integer step;

  always @(*) begin
    for (c = 0; c < CL2_NCORE; c = c + 1) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        cand[c][e] = valid_q[e] && pending_q[e][c];
      end
      upper = cand[c] & after_q;
      in_upper[c] = upper != {ENTRIES{1'b0}};
      has_cand[c] = cand[c] != {ENTRIES{1'b0}};
      upper_reach = upper;
      cand_reach = cand[c];
      for (step = 1; step < ENTRIES; step = step * 2) begin
        upper_reach = upper_reach | (upper_reach << step);
        cand_reach  = cand_reach | (cand_reach << step);
      end
      pool[c] = in_upper[c] ? upper : cand[c];
      from_first[c] = in_upper[c] ? upper_reach : cand_reach;
      past_first[c] = from_first[c] << 1;
      first_hot = from_first[c] & ~past_first[c];
      first_idx[c] = {CL2_STAG_IDX_W{1'b0}};
      for (e = 0; e < ENTRIES; e = e + 1) begin
        first_idx[c] = first_idx[c] |
            (first_hot[e] ? e[CL2_STAG_IDX_W-1:0] : {CL2_STAG_IDX_W{1'b0}});
      end
    end

    // Core c's first comes no later than core o's when it lies after the
    // last pick and o's does not, or both lie on the same side and o has no
    // entry below c's first. Two cores with the same first may both win.
    for (c = 0; c < CL2_NCORE; c = c + 1) begin
      for (o = 0; o < CL2_NCORE; o = o + 1) begin
        not_after[c][o] = (in_upper[c] && !in_upper[o]) || ((in_upper[c] == in_upper[o]) &&
            ((pool[o] & ~from_first[c]) == {ENTRIES{1'b0}}));
      end
    end

    offered = has_cand & ~busy_q & xbar_snp_ready;
    pick_v = offered != {CL2_NCORE{1'b0}};
    pick = {CL2_STAG_IDX_W{1'b0}};
    after_next = {ENTRIES{1'b0}};
    for (c = 0; c < CL2_NCORE; c = c + 1) begin
      winner[c] = offered[c] && ((offered & ~not_after[c]) == {CL2_NCORE{1'b0}});
      pick = pick | (winner[c] ? first_idx[c] : {CL2_STAG_IDX_W{1'b0}});
      after_next = after_next | (winner[c] ? past_first[c] : {ENTRIES{1'b0}});
    end
  end

  // An entry set up again while its old line is being read would send with
  // the old line, so that candidate is dropped.
  wire reread = pipe_p4_snp_new && (pipe_p4_snp_idx == read_idx_q);

  // An empty mask after reset serves entry 0 first.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q  <= 1'b0;
      cand_q  <= 1'b0;
      after_q <= {ENTRIES{1'b0}};
    end else begin
      read_q <= pick_v;
      cand_q <= read_q && !reread;
      if (pick_v) begin
        after_q <= after_next;
      end
    end
  end

  always @(posedge clk) begin
    read_idx_q <= pick;
    cand_idx_q <= read_idx_q;
  end

  // TABLE RAM
  wire [CL2_SNP_OP_W+CL2_LA_W-1:0] cand_entry;
  wire [CL2_SNP_OP_W-1:0] cand_opcode = cand_entry[CL2_SNP_OP_W+CL2_LA_W-1:CL2_LA_W];
  wire [CL2_LA_W-1:0] cand_line = cand_entry[CL2_LA_W-1:0];

  cl2_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(CL2_SNP_OP_W + CL2_LA_W)
  ) u_table (
      .clk  (clk),
      .re   (pick_v),
      .raddr(pick),
      .rdata(cand_entry),
      .we   (pipe_p4_snp_new),
      .waddr(pipe_p4_snp_idx),
      .wdata({pipe_p4_snp_opcode, pipe_p4_snp_line})
  );

  assign snp_query_line = cand_line;

  // CORE CHOICE AND OUTPUT REGISTER
  reg out_v_q;
  reg [CL2_CORE_W-1:0] out_core_q;
  reg [CL2_SNP_OP_W-1:0] out_opcode_q;
  reg [CL2_LA_W-1:0] out_line_q;
  reg [CL2_STAG_IDX_W-1:0] out_idx_q;
  reg [CL2_CORE_W-1:0] send_core;
  wire out_taken = out_v_q && xbar_snp_ready[out_core_q];
  wire out_free = !out_v_q || out_taken;
  wire [   CL2_NCORE-1:0] sendable = (cand_q && valid_q[cand_idx_q]) ?
      (pending_q[cand_idx_q] & ~busy_q & xbar_snp_ready & ~trk_block) : {CL2_NCORE{1'b0}};
  wire                   send = out_free && |sendable &&
      !(pipe_p4_snp_close && (pipe_p4_snp_close_idx == cand_idx_q));

  always @(*) begin
    send_core = {CL2_CORE_W{1'b0}};
    for (e = CL2_NCORE - 1; e >= 0; e = e - 1) begin
      if (sendable[e]) begin
        send_core = e[CL2_CORE_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_v_q <= 1'b0;
    end else if (send) begin
      out_v_q <= 1'b1;
    end else if (out_taken) begin
      out_v_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (send) begin
      out_core_q   <= send_core;
      out_opcode_q <= cand_opcode;
      out_line_q   <= cand_line;
      out_idx_q    <= cand_idx_q;
    end
  end

  assign bank_snp_valid  = out_v_q;
  assign bank_snp_core   = out_core_q;
  assign bank_snp_opcode = out_opcode_q;
  assign bank_snp_addr   = out_line_q;
  assign bank_snp_stag   = {cfg_bank_id, out_idx_q};

  // COMPLETION PICK
  reg [       ENTRIES-1:0] finished;
  reg                      done_v;
  reg [CL2_STAG_IDX_W-1:0] done_idx;

  always @(*) begin
    done_v   = 1'b0;
    done_idx = {CL2_STAG_IDX_W{1'b0}};
    for (e = ENTRIES - 1; e >= 0; e = e - 1) begin
      finished[e] = valid_q[e] && (pending_q[e] == {CL2_NCORE{1'b0}}) &&
          (outst_q[e] == {CL2_NCORE{1'b0}});
      if (finished[e]) begin
        done_v   = 1'b1;
        done_idx = e[CL2_STAG_IDX_W-1:0];
      end
    end
  end

  assign snp_done_v   = done_v;
  assign snp_done_idx = done_idx;

  // TABLE UPDATE
  wire [CL2_NCORE-1:0] core_bit = {{(CL2_NCORE - 1) {1'b0}}, 1'b1} << pipe_p4_core;
  wire [CL2_NCORE-1:0] send_bit = {{(CL2_NCORE - 1) {1'b0}}, 1'b1} << send_core;

  // LAST RESPONSE
  // Asked at P3. An entry only loses targets until the response reaches P4,
  // so a last response at P3 is still the last one at P4.
  wire [CL2_NCORE-1:0] p3_core_bit = {{(CL2_NCORE - 1) {1'b0}}, 1'b1} << pipe_p3_core;
  wire [CL2_NCORE-1:0] p3_left = (pending_q[pipe_p3_snp_idx] | outst_q[pipe_p3_snp_idx]) &
      ~p3_core_bit;

  assign snp_last_p3 = valid_q[pipe_p3_snp_idx] && (p3_left == {CL2_NCORE{1'b0}});

  // RESPONSE MATCH
  // Looked up at P2 and registered for P3. A core has one SRSP message in
  // the pipeline at a time, so only a send to that core can change its bit
  // before P4, and a response that found no snoop at P2 is dropped even if
  // one is sent meanwhile. Indices past the table match nothing.
  wire p2_in_table = pipe_p2_snp_idx < ENTRIES[CL2_STAG_IDX_W-1:0];
  wire [CL2_NCORE-1:0] p2_outst = p2_in_table ? outst_q[pipe_p2_snp_idx] : {CL2_NCORE{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_match_p3 <= 1'b0;
      snp_inval_p3 <= 1'b0;
    end else begin
      snp_match_p3 <= p2_in_table && valid_q[pipe_p2_snp_idx] && p2_outst[pipe_p2_core];
      snp_inval_p3 <= p2_in_table && inval_q[pipe_p2_snp_idx];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {ENTRIES{1'b0}};
      busy_q  <= {CL2_NCORE{1'b0}};
    end else begin
      if (done_v) begin
        valid_q[done_idx] <= 1'b0;
      end
      if (pipe_p4_snp_close && pipe_p4_snp_finish) begin
        valid_q[pipe_p4_snp_close_idx] <= 1'b0;
      end
      if (pipe_p4_snp_new) begin
        valid_q[pipe_p4_snp_idx] <= 1'b1;
      end
      busy_q <= (busy_q | (send ? send_bit : {CL2_NCORE{1'b0}})) &
          ~(pipe_p4_snp_close ? core_bit : {CL2_NCORE{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (send) begin
      pending_q[cand_idx_q] <= pending_q[cand_idx_q] & ~send_bit;
      outst_q[cand_idx_q]   <= outst_q[cand_idx_q] | send_bit;
    end
    if (pipe_p4_snp_close) begin
      pending_q[pipe_p4_snp_close_idx] <= pending_q[pipe_p4_snp_close_idx] & ~core_bit;
      outst_q[pipe_p4_snp_close_idx]   <= outst_q[pipe_p4_snp_close_idx] & ~core_bit;
    end
    if (pipe_p4_snp_new) begin
      pending_q[pipe_p4_snp_idx] <= pipe_p4_snp_targets;
      outst_q[pipe_p4_snp_idx]   <= {CL2_NCORE{1'b0}};
      inval_q[pipe_p4_snp_idx]   <= pipe_p4_snp_opcode == CL2_SNP_INVALIDATE;
    end
  end

  assign snp_core_busy = busy_q;

  // LINE OF THE OUTSTANDING SNOOP PER CORE
  reg [CL2_LA_W-1:0] busy_line_q[0:CL2_NCORE-1];

  always @(posedge clk) begin
    if (send) begin
      busy_line_q[send_core] <= cand_line;
    end
  end

  genvar g;
  generate
    for (g = 0; g < CL2_NCORE; g = g + 1) begin : g_busy_line
      assign snp_busy_line_flat[g*CL2_LA_W+:CL2_LA_W] = busy_line_q[g];
    end
  endgenerate

endmodule
