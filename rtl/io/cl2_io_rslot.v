// Read slots of the I/O port: line splitter, waiting-line count, slot pools and slot table.
module cl2_io_rslot #(
    parameter integer BANKS  = 4,
    parameter integer SETS   = 512,
    parameter integer SLOTS  = 64,
    parameter integer BURSTS = 64
) (
    clk,
    rst_n,
    ar_in_take,
    ar_in_line,
    ar_hold,
    ar_addr,
    ar_take,
    ar_err,
    ar_mask,
    ar_lines,
    rb_new,
    sp_active,
    sp_first,
    sp_alloc,
    sp_done,
    sp_burst,
    sp_prev,
    sp_gid,
    head_slot,
    rd_head,
    rd_issue,
    rd_cand_valid,
    rd_cand_slot,
    rd_head_addr,
    release_valid,
    release_slot,
    rs_next_valid,
    rs_next,
    rs_arrived,
    xbar_rspd_valid,
    bank_rspd_txn,
    bank_rspd_half,
    rsp_gid
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, each unit uses a few
  /* verilator lint_off UNUSEDSIGNAL */  // hash helpers read only some address bits
  `include "cl2_defs.vh"
  `include "cl2_geom.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOTS_PER_BANK = SLOTS / BANKS;
  localparam integer SLOT_W = $clog2(SLOTS_PER_BANK);
  localparam integer GID_W = $clog2(SLOTS);
  localparam integer BANK_IDX_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam integer BURST_W = $clog2(BURSTS);
  localparam integer OFFSET_W = 12;
  localparam integer PAGE_W = CL2_PA_W - OFFSET_W;
  localparam integer LINE_IDX_W = OFFSET_W - CL2_OFFSET_W;
  localparam integer LINES_W = 6;
  localparam integer HALF_LSB = CL2_OFFSET_W - 1;
  localparam integer WAIT_W = 7;  // lines of a bank accepted and not yet granted
  localparam integer WAIT_CAP = 2;
  localparam [WAIT_W-1:0] WAIT_LIMIT = WAIT_CAP[WAIT_W-1:0];

  input wire clk;
  input wire rst_n;

  // AR HANDSHAKE
  input wire ar_in_take;
  input wire [CL2_LA_W-1:0] ar_in_line;
  output reg ar_hold;  // hold ARREADY, a bank has WAIT_CAP lines waiting

  // NEW BURST
  /* verilator lint_off UNUSEDSIGNAL */  // the line offset is not needed
  input wire [CL2_PA_W-1:0] ar_addr;
  input wire [OFFSET_W-1:0] ar_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire ar_take;
  input wire ar_err;
  input wire [LINES_W-1:0] ar_lines;
  input wire [BURST_W-1:0] rb_new;

  // SPLITTER
  output reg sp_active;
  output reg sp_first;
  output wire sp_alloc;
  output wire sp_done;
  output reg [BURST_W-1:0] sp_burst;
  output reg [GID_W-1:0] sp_prev;
  output wire [GID_W-1:0] sp_gid;

  // HEADS
  input wire [BANKS*SLOT_W-1:0] head_slot;
  input wire [BANKS-1:0] rd_head;  // the head of the bank is a read
  input wire [BANKS-1:0] rd_issue;  // the read head of the bank is granted
  output wire [BANKS-1:0] rd_cand_valid;
  output wire [BANKS*SLOT_W-1:0] rd_cand_slot;
  output reg [BANKS*CL2_PA_W-1:0] rd_head_addr;

  // SLOT TABLE
  input wire release_valid;  // the sequencer releases a slot
  input wire [GID_W-1:0] release_slot;
  output reg [SLOTS-1:0] rs_next_valid;  // the next line of the burst has a slot
  output reg [SLOTS*GID_W-1:0] rs_next;
  output reg [2*SLOTS-1:0] rs_arrived;  // [slot*2+half]

  // READ DATA FROM THE BANKS
  input wire [BANKS-1:0] xbar_rspd_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the slot is the low bits of the transaction ID
  input wire [BANKS*CL2_TXN_W-1:0] bank_rspd_txn;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BANKS-1:0] bank_rspd_half;
  output reg [BANKS*GID_W-1:0] rsp_gid;

  // SLOT NUMBER FROM BANK AND SLOT IN BANK
  /* verilator lint_off UNUSEDSIGNAL */  // with one bank the bank bit is dropped
  function automatic [GID_W-1:0] gid_of;
    input [BANK_IDX_W-1:0] bank;
    input [SLOT_W-1:0] slot;
    reg [BANK_IDX_W+SLOT_W-1:0] number;
    begin
      number = {bank, slot};
      gid_of = number[GID_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // READ SLOTS
  wire [SLOTS-1:0] rs_busy;
  reg [SLOTS-1:0] rs_issued;
  reg [SLOTS*CL2_LA_W-1:0] rs_line;
  reg [SLOTS-1:0] rs_crit;

  /* verilator lint_off UNUSEDSIGNAL */  // checked by the bound assertions
  reg [BANKS*GID_W-1:0] head_gid;
  /* verilator lint_on UNUSEDSIGNAL */

  // SPLITTER
  reg [PAGE_W-1:0] sp_page;
  reg [LINE_IDX_W-1:0] sp_line;
  reg [LINE_IDX_W-1:0] sp_line_mask;
  reg [LINES_W-1:0] sp_left;  // lines after the current one
  reg sp_crit;

  wire [CL2_LA_W-1:0] sp_la;
  /* verilator lint_off UNUSEDSIGNAL */  // bank numbers above BANKS are zero
  wire [CL2_BANK_ID_W-1:0] sp_bank_id;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BANK_IDX_W-1:0] sp_bank;
  wire [LINE_IDX_W-1:0] sp_line_next;
  reg [SLOT_W-1:0] sp_free_slot;
  reg [SLOTS-1:0] sp_onehot;
  reg [SLOTS-1:0] prev_onehot;

  // LINES WAITING FOR A GRANT
  /* verilator lint_off UNUSEDSIGNAL */  // bank numbers above BANKS are zero
  wire [CL2_BANK_ID_W-1:0] in_bank_id;
  wire [CL2_BANK_ID_W-1:0] queue_bank_id;
  wire [CL2_BANK_ID_W-1:0] next_bank_id;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BANK_IDX_W-1:0] in_bank;
  wire [BANK_IDX_W-1:0] queue_bank;
  wire [BANK_IDX_W-1:0] next_bank;
  reg [BANKS*WAIT_W-1:0] wait_count;
  reg [BANKS*WAIT_W-1:0] wait_kept;  // without this cycle's handshake
  reg [BANKS*WAIT_W-1:0] wait_next;

  // POOLS
  wire [BANKS-1:0] pool_free_any;
  wire [BANKS*SLOT_W-1:0] pool_free_slot;
  reg [SLOTS-1:0] pool_eligible;
  reg [SLOTS-1:0] pool_free;
  /* verilator lint_off UNUSEDSIGNAL */  // with one bank the bank bit is dropped
  reg [BANK_IDX_W+SLOT_W-1:0] release_number;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BANK_IDX_W-1:0] release_bank;
  wire [BANKS-1:0] pool_pick_valid;
  wire [BANKS*SLOT_W-1:0] pool_pick_slot;

  genvar gb;

  // SPLITTER
  // One line per cycle into a free slot of the line's bank, in burst order.
  // The next burst is loaded in the cycle its predecessor allocates its last
  // line.
  assign sp_la = {sp_page, sp_line};
  assign sp_bank_id = cl2_bank_of(sp_la);
  assign sp_bank = sp_bank_id[BANK_IDX_W-1:0];
  assign sp_alloc = sp_active && pool_free_any[sp_bank];
  assign sp_done = sp_alloc && sp_left == {LINES_W{1'b0}};
  assign sp_gid = gid_of(sp_bank, sp_free_slot);
  assign sp_line_next = (sp_line & ~sp_line_mask) | ((sp_line + 1'b1) & sp_line_mask);

  always @(*) begin : split_decode
    integer b;
    integer g;

    sp_free_slot = {SLOT_W{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      sp_free_slot = sp_free_slot
          | (pool_free_slot[b*SLOT_W+:SLOT_W] & {SLOT_W{sp_bank == b[BANK_IDX_W-1:0]}});
    end
    for (g = 0; g < SLOTS; g = g + 1) begin
      sp_onehot[g]   = sp_gid == g[GID_W-1:0];
      prev_onehot[g] = sp_prev == g[GID_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_active <= 1'b0;
      sp_first  <= 1'b0;
    end else if (ar_take) begin
      sp_active <= !ar_err;
      sp_first  <= 1'b1;
    end else if (sp_alloc) begin
      sp_active <= !sp_done;
      sp_first  <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ar_take) begin
      sp_burst     <= rb_new;
      sp_page      <= ar_addr[CL2_PA_W-1:OFFSET_W];
      sp_line      <= ar_addr[OFFSET_W-1:CL2_OFFSET_W];
      sp_line_mask <= ar_mask[OFFSET_W-1:CL2_OFFSET_W];
      sp_left      <= ar_lines;
      sp_crit      <= ar_addr[HALF_LSB];
    end else if (sp_alloc) begin
      sp_line <= sp_line_next;
      sp_left <= sp_left - 1'b1;
      sp_prev <= sp_gid;
    end
  end

  // LINES WAITING FOR A GRANT
  // A line counts in its bank from the AR handshake (the first line of a
  // burst) or from the cycle the splitter moves on to it (the others) until
  // the bank grants it. ARREADY is held while any bank has WAIT_CAP lines
  // waiting, so a master that keeps ARVALID high queues at most that many
  // reads in front of a loaded bank. Lines granted and in flight toward
  // memory do not count.
  //
  // The hold looks at the count before this cycle's grants, which keeps
  // xbar_req_grant off the ARREADY output. A grant reopens ARREADY in the
  // next cycle. An error burst leaves the count a cycle after its handshake
  // and is not looked at, because ar_take depends on ARREADY.
  assign in_bank_id = cl2_bank_of(ar_in_line);
  assign queue_bank_id = cl2_bank_of(ar_addr[CL2_PA_W-1:CL2_OFFSET_W]);
  assign next_bank_id = cl2_bank_of({sp_page, sp_line_next});
  assign in_bank = in_bank_id[BANK_IDX_W-1:0];
  assign queue_bank = queue_bank_id[BANK_IDX_W-1:0];
  assign next_bank = next_bank_id[BANK_IDX_W-1:0];

  always @(*) begin : waiting_lines
    integer b;
    reg [WAIT_W-1:0] count;

    ar_hold = 1'b0;
    for (b = 0; b < BANKS; b = b + 1) begin
      count = wait_count[b*WAIT_W+:WAIT_W];
      if (sp_alloc && !sp_done && next_bank == b[BANK_IDX_W-1:0]) begin
        count = count + 1'b1;
      end
      ar_hold = ar_hold || count >= WAIT_LIMIT;
      if (rd_issue[b]) begin
        count = count - 1'b1;
      end
      wait_kept[b*WAIT_W+:WAIT_W] = count;
    end
  end

  always @(*) begin : waiting_next
    integer b;
    reg [WAIT_W-1:0] count;

    for (b = 0; b < BANKS; b = b + 1) begin
      count = wait_kept[b*WAIT_W+:WAIT_W];
      if (ar_take && ar_err && queue_bank == b[BANK_IDX_W-1:0]) begin
        count = count - 1'b1;
      end
      if (ar_in_take && in_bank == b[BANK_IDX_W-1:0]) begin
        count = count + 1'b1;
      end
      wait_next[b*WAIT_W+:WAIT_W] = count;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count <= {(BANKS * WAIT_W) {1'b0}};
    end else begin
      wait_count <= wait_next;
    end
  end

  // SLOT POOLS
  // The head slot is left out of the pick whether or not it is granted,
  // which keeps xbar_req_grant off the age matrices. The pick is only
  // loaded when the head is granted or empty.
  always @(*) begin : pool_masks
    integer b;
    integer s;

    for (b = 0; b < BANKS; b = b + 1) begin
      for (s = 0; s < SLOTS_PER_BANK; s = s + 1) begin
        pool_eligible[b*SLOTS_PER_BANK+s] = rs_busy[b*SLOTS_PER_BANK+s]
            && !rs_issued[b*SLOTS_PER_BANK+s]
            && !(rd_head[b] && head_slot[b*SLOT_W+:SLOT_W] == s[SLOT_W-1:0]);
      end
    end
  end

  always @(*) begin : release_decode
    integer g;

    for (g = 0; g < SLOTS; g = g + 1) begin
      pool_free[g] = release_valid && release_slot == g[GID_W-1:0];
    end
    release_number = {(BANK_IDX_W + SLOT_W) {1'b0}};
    release_number[GID_W-1:0] = release_slot;
  end

  assign release_bank = release_number[BANK_IDX_W+SLOT_W-1:SLOT_W];

  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_pool
      cl2_io_age #(
          .SLOTS (SLOTS_PER_BANK),
          .SLOT_W(SLOT_W)
      ) u_pool (
          .clk        (clk),
          .rst_n      (rst_n),
          .alloc_valid(sp_alloc && sp_bank == gb),
          .free_mask  (pool_free[gb*SLOTS_PER_BANK+:SLOTS_PER_BANK]),
          .reuse_valid(release_valid && release_bank == gb),
          .reuse_slot (release_slot[SLOT_W-1:0]),
          .eligible   (pool_eligible[gb*SLOTS_PER_BANK+:SLOTS_PER_BANK]),
          .slot_busy  (rs_busy[gb*SLOTS_PER_BANK+:SLOTS_PER_BANK]),
          .free_any   (pool_free_any[gb]),
          .free_slot  (pool_free_slot[gb*SLOT_W+:SLOT_W]),
          .pick_valid (pool_pick_valid[gb]),
          .pick_slot  (pool_pick_slot[gb*SLOT_W+:SLOT_W])
      );

      // A line is offered in the cycle it takes its slot when no older
      // line of the bank waits, one cycle before the pool could pick it.
      assign rd_cand_valid[gb] = pool_pick_valid[gb] || (sp_alloc && sp_bank == gb);
      assign rd_cand_slot[gb*SLOT_W+:SLOT_W] = pool_pick_valid[gb]
          ? pool_pick_slot[gb*SLOT_W+:SLOT_W] : sp_free_slot;
    end
  endgenerate

  // HEAD ADDRESS AND RESPONSE SLOTS
  // The head address is the line address with the critical half in bit 5.
  always @(*) begin : slot_numbers
    integer b;
    integer s;
    integer g;
    reg hit;

    rd_head_addr = {(BANKS * CL2_PA_W) {1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      head_gid[b*GID_W+:GID_W] = gid_of(b[BANK_IDX_W-1:0], head_slot[b*SLOT_W+:SLOT_W]);
      rsp_gid[b*GID_W+:GID_W]  = gid_of(b[BANK_IDX_W-1:0], bank_rspd_txn[b*CL2_TXN_W+:SLOT_W]);
      for (s = 0; s < SLOTS_PER_BANK; s = s + 1) begin
        g = b * SLOTS_PER_BANK + s;
        hit = head_slot[b*SLOT_W+:SLOT_W] == s[SLOT_W-1:0];
        rd_head_addr[b*CL2_PA_W+:CL2_PA_W] = rd_head_addr[b*CL2_PA_W+:CL2_PA_W] | ({
          rs_line[g*CL2_LA_W+:CL2_LA_W], rs_crit[g], {(CL2_OFFSET_W - 1) {1'b0}}
        } & {CL2_PA_W{hit}});
      end
    end
  end

  // SLOT STATE
  // A slot released by the sequencer can be allocated again in the cycle
  // of its release. Its old row is read in that cycle, long before a new
  // line can come back from a bank.
  always @(posedge clk or negedge rst_n) begin : slot_control
    integer b;
    integer s;
    integer g;

    if (!rst_n) begin
      rs_issued     <= {SLOTS{1'b0}};
      rs_arrived    <= {(2 * SLOTS) {1'b0}};
      rs_next_valid <= {SLOTS{1'b0}};
    end else begin
      for (g = 0; g < SLOTS; g = g + 1) begin
        if (sp_alloc && sp_onehot[g]) begin
          rs_issued[g]       <= 1'b0;
          rs_arrived[g*2+:2] <= 2'b00;
          rs_next_valid[g]   <= 1'b0;
        end
        if (sp_alloc && !sp_first && prev_onehot[g]) begin
          rs_next_valid[g] <= 1'b1;
        end
      end
      for (b = 0; b < BANKS; b = b + 1) begin
        for (s = 0; s < SLOTS_PER_BANK; s = s + 1) begin
          g = b * SLOTS_PER_BANK + s;
          if (rd_issue[b] && head_slot[b*SLOT_W+:SLOT_W] == s[SLOT_W-1:0]) begin
            rs_issued[g] <= 1'b1;
          end
          if (xbar_rspd_valid[b] && bank_rspd_txn[b*CL2_TXN_W+:SLOT_W] == s[SLOT_W-1:0]) begin
            if (bank_rspd_half[b]) begin
              rs_arrived[g*2+1] <= 1'b1;
            end else begin
              rs_arrived[g*2] <= 1'b1;
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin : slot_payload
    integer g;

    for (g = 0; g < SLOTS; g = g + 1) begin
      if (sp_alloc && sp_onehot[g]) begin
        rs_line[g*CL2_LA_W+:CL2_LA_W] <= sp_la;
        rs_crit[g] <= sp_first && sp_crit;
      end
      if (sp_alloc && !sp_first && prev_onehot[g]) begin
        rs_next[g*GID_W+:GID_W] <= sp_gid;
      end
    end
  end

endmodule
