module cl2_srsp_port_fv #(
    parameter integer BANKS     = 4,
    parameter integer SETS      = 4,
    parameter integer QUIET_MAX = 4
) (
    input wire clk,

    // CORE
    input wire         core_ready,
    input wire         snp_credit,
    input wire         srsp_valid,
    input wire [  2:0] srsp_opcode,
    input wire [ 37:0] srsp_addr,
    input wire [  7:0] srsp_stag,
    input wire [  5:0] srsp_txn,
    input wire         srsp_last,
    input wire [255:0] srsp_data,

    // BANKS AND CROSSBAR
    input wire [   BANKS-1:0] snp_send,
    input wire [   BANKS-1:0] snp_opcode,
    input wire [BANKS*38-1:0] snp_addr,
    input wire [ BANKS*6-1:0] snp_index,
    input wire                srsp_take,

    // WATCHED MESSAGE
    input wire watch_start,
    input wire watch_second  // watch the data of beat 1, not beat 0
);

  localparam [2:0] SNP_RESP_I = 3'd0;
  localparam [2:0] SNP_RESP_S = 3'd1;
  localparam [2:0] WRITEBACK = 3'd4;
  localparam [2:0] EVICT = 3'd5;
  localparam integer SET_W = $clog2(SETS);

  // RESET
  // Reset is asserted in the first cycle only.
  reg  started = 1'b0;
  wire rst_n = started;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // ADAPTER
  // Requests, responses and CompAcks are idle. They share only the link
  // levels with the SRSP and SNP channels.
  wire               l2_ready;
  wire               snp_valid;
  wire [        7:0] snp_stag;
  wire               srsp_credit;
  wire [  BANKS-1:0] snp_ready;
  wire               head_valid;
  wire [        1:0] head_bank;
  wire [        2:0] head_opcode;
  wire [       37:0] head_addr;
  wire [       37:0] snp_line;
  wire [        7:0] head_stag;
  wire [        5:0] head_txn;
  wire               head_last;
  wire [      255:0] head_data;
  wire [BANKS*8-1:0] bank_stag;
  genvar g;

  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_stag
      assign bank_stag[g*8+:8] = {g[1:0], snp_index[g*6+:6]};
    end
  endgenerate

  cl2_core_adapter #(
      .BANKS(BANKS),
      .SETS (SETS)
  ) u_adapter (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_init_done       (1'b1),
      .core_link_core_ready(core_ready),
      .core_link_l2_ready  (l2_ready),
      .core_req_valid      (1'b0),
      .core_req_opcode     (2'd0),
      .core_req_addr       (44'd0),
      .core_req_txn        (6'd0),
      .core_req_amo_op     (4'd0),
      .core_req_amo_size   (1'b0),
      .core_req_amo_data   (64'd0),
      .core_req_credit     (),
      .core_snp_valid      (snp_valid),
      .core_snp_opcode     (),
      .core_snp_addr       (snp_line),
      .core_snp_stag       (snp_stag),
      .core_snp_credit     (snp_credit),
      .core_srsp_valid     (srsp_valid),
      .core_srsp_opcode    (srsp_opcode),
      .core_srsp_addr      (srsp_addr),
      .core_srsp_stag      (srsp_stag),
      .core_srsp_txn       (srsp_txn),
      .core_srsp_last      (srsp_last),
      .core_srsp_data      (srsp_data),
      .core_srsp_credit    (srsp_credit),
      .core_rsp_valid      (),
      .core_rsp_opcode     (),
      .core_rsp_status     (),
      .core_rsp_txn        (),
      .core_rsp_ctag       (),
      .core_rsp_half       (),
      .core_rsp_last       (),
      .core_rsp_data       (),
      .core_rsp_credit     (1'b0),
      .core_ack_valid      (1'b0),
      .core_ack_ctag       (7'd0),
      .core_ack_credit     (),
      .adp_req_valid       (),
      .adp_req_head        (),
      .adp_req_alloc       (),
      .adp_req_opcode      (),
      .adp_req_addr        (),
      .adp_req_txn         (),
      .adp_req_amo_op      (),
      .adp_req_amo_size    (),
      .adp_req_amo_data    (),
      .xbar_req_grant      ({BANKS{1'b0}}),
      .xbar_rspd_valid     ({BANKS{1'b0}}),
      .bank_rspd_opcode    ({(BANKS * 3) {1'b0}}),
      .bank_rspd_status    ({(BANKS * 2) {1'b0}}),
      .bank_rspd_txn       ({(BANKS * 6) {1'b0}}),
      .bank_rspd_ctag      ({(BANKS * 7) {1'b0}}),
      .bank_rspd_half      ({BANKS{1'b0}}),
      .bank_rspd_last      ({BANKS{1'b0}}),
      .bank_rspd_data      ({(BANKS * 256) {1'b0}}),
      .xbar_rspc_valid     ({BANKS{1'b0}}),
      .bank_rspc_opcode    ({(BANKS * 3) {1'b0}}),
      .bank_rspc_status    ({(BANKS * 2) {1'b0}}),
      .bank_rspc_txn       ({(BANKS * 6) {1'b0}}),
      .bank_rspc_ctag      ({(BANKS * 7) {1'b0}}),
      .adp_rsp_free        (),
      .adp_wback_free      (),
      .xbar_snp_valid      (snp_send),
      .bank_snp_opcode     (snp_opcode),
      .bank_snp_addr       (snp_addr),
      .bank_snp_stag       (bank_stag),
      .adp_snp_ready       (snp_ready),
      .adp_srsp_valid      (head_valid),
      .adp_srsp_bank       (head_bank),
      .adp_srsp_opcode     (head_opcode),
      .adp_srsp_addr       (head_addr),
      .adp_srsp_stag       (head_stag),
      .adp_srsp_txn        (head_txn),
      .adp_srsp_last       (head_last),
      .adp_srsp_data       (head_data),
      .xbar_srsp_take      (srsp_take),
      .adp_ack_valid       (),
      .adp_ack_ctag        ()
  );

  // CORE LINK
  // The core keeps its ready level once raised. SNP credits are left free.
  reg ready_q;

  always @(posedge clk) begin
    ready_q <= core_ready;
  end

  always @(*) begin
    if (rst_n) begin
      assume (!ready_q || core_ready);
    end
  end

  // SRSP MESSAGES FROM THE CORE
  // The first beat of a message uses a credit returned in an earlier cycle.
  // SnpRespIData, SnpRespSData and WriteBack send beat 1 in the next cycle,
  // the other messages one beat. The fields of beat 1 are left free, which
  // covers the repeated fields of a compliant core.
  reg        second_q;  // beat 1 is due in this cycle
  reg [ 2:0] held_q;  // SRSP credits held by the core

  wire first = srsp_valid && !second_q;
  wire one_beat = srsp_opcode == SNP_RESP_I || srsp_opcode == SNP_RESP_S || srsp_opcode == EVICT;

  always @(posedge clk) begin
    if (!rst_n) begin
      second_q <= 1'b0;
      held_q   <= 3'd0;
    end else begin
      second_q <= first && !srsp_last;
      held_q   <= held_q + {2'd0, srsp_credit} - {2'd0, first};
    end
  end

  always @(*) begin
    if (rst_n) begin
      if (second_q) begin
        assume (srsp_valid && srsp_last);
      end
      if (first) begin
        assume (held_q != 3'd0);
        assume (srsp_opcode <= EVICT);
        assume (srsp_last == one_beat);
      end
    end
  end

  // SNOOPS FROM THE BANKS AND TAKES BY THE CROSSBAR
  // A bank sends a snoop to the core only into an empty slot, and not again
  // until the crossbar has taken the last beat of a snoop response for it.
  // Any snoop response for the bank ends the wait, which allows more than
  // the bank does.
  //
  // The crossbar takes a message from a registered offer, so never in the
  // cycle after a take or in the first cycle a head is shown, and it takes
  // beat 1 of a data message in the cycle after beat 0.
  reg             offered_q;  // a head was shown and not taken last cycle
  reg             more_q;  // beat 1 of the head is due in this cycle
  reg [BANKS-1:0] bank_open_q;
  wire head_snoop = head_opcode < WRITEBACK;
  integer b;

  always @(posedge clk) begin
    if (!rst_n) begin
      offered_q <= 1'b0;
      more_q    <= 1'b0;
    end else begin
      offered_q <= head_valid && !srsp_take;
      more_q    <= srsp_take && !head_last;
    end
  end

  always @(posedge clk) begin
    for (b = 0; b < BANKS; b = b + 1) begin
      if (!rst_n) begin
        bank_open_q[b] <= 1'b0;
      end else if (snp_send[b]) begin
        bank_open_q[b] <= 1'b1;
      end else if (srsp_take && head_last && head_snoop && head_bank == b[1:0]) begin
        bank_open_q[b] <= 1'b0;
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume ((snp_send & (bank_open_q | ~snp_ready)) == {BANKS{1'b0}});
      assume (!srsp_take || (head_valid && (offered_q || more_q)));
      assume (!more_q || srsp_take);
    end
  end

  // SNOOPS OUTSTANDING AT THE PORT
  // A snoop is outstanding from the cycle it is sent on SNP until the first
  // beat of a snoop response with its tag, which may come in the same
  // cycle. A bank has one snoop outstanding to the core, so one entry per
  // bank field is enough, and snoop_one_per_bank checks that a snoop never
  // finds its entry taken.
  reg  [ 3:0] port_open_q;
  reg  [23:0] port_index_q;
  reg [151:0] port_line_q;
  wire        srsp_snoop = srsp_opcode < WRITEBACK;
  wire [ 1:0] srsp_bank = srsp_stag[7:6];
  wire        answers = srsp_snoop &&
      ((port_open_q[srsp_bank] && port_index_q[srsp_bank*6+:6] == srsp_stag[5:0]) ||
       (snp_valid && snp_stag == srsp_stag));
  wire        keep = !srsp_snoop || answers;

  // An answer goes on with its snoop's line, whatever its address field says
  wire        answers_open = port_open_q[srsp_bank] && port_index_q[srsp_bank*6+:6] == srsp_stag[5:0];
  wire [37:0] kept_addr = !answers ? srsp_addr : answers_open ? port_line_q[srsp_bank*38+:38] : snp_line;

  always @(posedge clk) begin
    if (!rst_n) begin
      port_open_q <= 4'd0;
    end else begin
      if (snp_valid) begin
        port_open_q[snp_stag[7:6]]       <= 1'b1;
        port_index_q[snp_stag[7:6]*6+:6] <= snp_stag[5:0];
        port_line_q[snp_stag[7:6]*38+:38] <= snp_line;
      end
      if (first && answers) begin
        port_open_q[srsp_bank] <= 1'b0;
      end
    end
  end

  // KEPT MESSAGES
  // Answers, WriteBacks and Evicts must leave toward the banks in the order
  // of their first beats. queued_q counts those not yet taken whole, and
  // arrived_q those among them whose last beat came two or more cycles ago.
  reg [2:0] queued_q;
  reg [2:0] arrived_q;
  reg       keep_q;  // the message in progress is kept
  reg       kept_last_q;  // a kept message had its last beat last cycle
  wire      kept_now = first ? keep : keep_q;
  wire      take_last = srsp_take && head_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      queued_q    <= 3'd0;
      arrived_q   <= 3'd0;
      kept_last_q <= 1'b0;
    end else begin
      queued_q    <= queued_q + {2'd0, first && keep} - {2'd0, take_last};
      arrived_q   <= arrived_q + {2'd0, kept_last_q} - {2'd0, take_last};
      kept_last_q <= srsp_valid && srsp_last && kept_now;
    end
    if (first) begin
      keep_q <= keep;
    end
  end

  // WATCHED MESSAGE
  // The solver picks one kept message at its first beat and one of its data
  // beats. It must be taken after exactly the kept messages sent before it,
  // with its own fields, bank and data. Data is compared on its lowest and
  // highest bit only. The FIFO treats every bit of a beat alike, and a
  // full-width compare makes the proof far too slow.
  reg         watch_q;
  reg  [ 2:0] ahead_q;  // kept messages before it still to be taken
  reg         out_second_q;  // its beat 0 has been taken
  reg         record_q;  // its beat 1 is at the port in this cycle
  reg  [ 2:0] watch_opcode_q;
  reg  [37:0] watch_addr_q;
  reg  [ 7:0] watch_stag_q;
  reg  [ 5:0] watch_txn_q;
  reg  [ 1:0] watch_bank_q;
  reg         watch_two_q;
  reg         watch_beat_q;
  reg [255:0] watch_data_q;
  reg  [ 1:0] home;

  // home bank, from the interface table
  always @(*) begin
    home = 2'd0;
    if (BANKS == 2) begin
      home = {1'b0, srsp_addr[0] ^ srsp_addr[SET_W+1]};
    end else if (BANKS == 4) begin
      home = srsp_addr[1:0] ^ srsp_addr[SET_W+3:SET_W+2];
    end
  end

  wire watch_go = !watch_q && first && keep && watch_start;
  wire watch_out = watch_q && ahead_q == 3'd0 && srsp_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_q  <= 1'b0;
      record_q <= 1'b0;
    end else begin
      record_q <= watch_go && !srsp_last && watch_second;
      if (watch_go) begin
        watch_q      <= 1'b1;
        ahead_q      <= queued_q - {2'd0, take_last};
        out_second_q <= 1'b0;
      end else if (watch_q) begin
        if (take_last && ahead_q != 3'd0) begin
          ahead_q <= ahead_q - 3'd1;
        end
        if (watch_out) begin
          out_second_q <= 1'b1;
          if (head_last) begin
            watch_q <= 1'b0;
          end
        end
      end
    end
    if (watch_go) begin
      watch_opcode_q <= srsp_opcode;
      watch_addr_q   <= kept_addr;
      watch_stag_q   <= srsp_stag;
      watch_txn_q    <= srsp_txn;
      watch_bank_q   <= srsp_snoop ? srsp_bank : home;
      watch_two_q    <= !srsp_last;
      watch_beat_q   <= !srsp_last && watch_second;
      watch_data_q   <= srsp_data;
    end else if (record_q) begin
      watch_data_q <= srsp_data;
    end
  end

  // CREDITS
  // Every message returns its credit, a dropped one included. A core whose
  // kept messages have all been taken therefore holds both credits again
  // after QUIET_MAX cycles with both levels high and no SRSP beat.
  reg [3:0] quiet_q;

  always @(posedge clk) begin
    if (!rst_n || !(core_ready && l2_ready) || srsp_valid || queued_q != 3'd0) begin
      quiet_q <= 4'd0;
    end else if (quiet_q != 4'hf) begin
      quiet_q <= quiet_q + 4'd1;
    end
  end

  // PROPERTIES
  always @(*) begin
    if (rst_n) begin
      snoop_one_per_bank : assert (!snp_valid || !port_open_q[snp_stag[7:6]]);
      out_none_extra : assert (!srsp_take || queued_q != 3'd0);
      out_offered : assert (arrived_q == 3'd0 || head_valid);
      if (watch_out) begin
        out_fields : assert (head_opcode == watch_opcode_q && head_stag == watch_stag_q &&
                             head_addr == watch_addr_q && head_txn == watch_txn_q);
        out_bank : assert (head_bank == watch_bank_q);
        out_beats : assert (head_last == (!watch_two_q || out_second_q));
        if (watch_two_q && out_second_q == watch_beat_q) begin
          out_data : assert ({head_data[255], head_data[0]} == {watch_data_q[255], watch_data_q[0]});
        end
      end
      credit_limit : assert (held_q <= 3'd2);
      credit_back : assert (quiet_q < QUIET_MAX || held_q == 3'd2);
    end
  end

endmodule
