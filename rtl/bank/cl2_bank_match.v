// Tag compare, address matches and victim choice at P3, table state at P4.
module cl2_bank_match #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512
) (
    clk,
    rst_n,
    cfg_bank_id,
    srsp_p2,
    mshr_p2,
    set_p2,
    line_p2,
    first_way_p3,
    relink_p4,
    srsp_p3,
    mshr_p3,
    line_p3,
    part_p2,
    trow_ins_p3,
    clear_p3,
    prow_cmp_p3,
    v_p4,
    req_p4,
    line_p4,
    set_eq_p3,
    part_p4,
    evict_p4,
    mvic_p4,
    trow_p4,
    drow_p4,
    drow_cmp_p3,
    mshr_line_flat,
    mshr_valid,
    mshr_linked,
    mshr_tail,
    mshr_p4_v,
    mshr_p4,
    pin_p4,
    pin_way_p4,
    retire_p4,
    mshr_pin_v,
    mshr_pin_way_flat,
    mshr_miss,
    mshr_sent,
    mshr_installed,
    vic_line_flat,
    vic_valid,
    vic_free_idx,
    ctl_part_mask,
    hit_vec_p3,
    hit_p3,
    hit_way_p3,
    line_match_any_p3,
    vic_match_any_p3,
    vfix_p3,
    vway_p3,
    vvalid_p3,
    hit_p4,
    hit_way_p4,
    hdir_p4,
    pins_p4,
    found_exact_p4,
    busy_p4,
    tail_p4,
    merge_hit_p4,
    merge_mshr_p4,
    snooper_hit_p4,
    snooper_p4,
    vic_hit_p4,
    vfix_p4,
    vic_hit_idx_p4,
    vway_p4,
    vfound_p4,
    vvalid_p4,
    vline_p4,
    vdir_p4,
    vholders_p4
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  /* verilator lint_off UNUSEDSIGNAL */  // the bank hash ignores bank bits above the bank count
  `include "cl2_defs.vh"
  `include "cl2_geom.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TAGE_W = CL2_TAG_W + 1;
  localparam integer TROW_W = CL2_WAYS * TAGE_W;
  localparam integer DROW_W = CL2_WAYS * CL2_DIR_W;

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire [CL2_BANK_ID_W-1:0] cfg_bank_id;

  // OPERATION AT P2
  input wire srsp_p2;
  input wire [CL2_MSHR_W-1:0] mshr_p2;
  input wire [CL2_SET_W-1:0] set_p2;
  input wire [CL2_LA_W-1:0] line_p2;
  input wire first_way_p3;  // a by-way operation whose line is found at P3
  input wire relink_p4;  // MSHR mshr_p4 takes line_p4 at the end of this cycle

  // OPERATION AT P3
  input wire srsp_p3;
  input wire [CL2_MSHR_W-1:0] mshr_p3;
  input wire [CL2_LA_W-1:0] line_p3;
  input wire [CL2_SRC_W-1:0] part_p2;  // partition mask index
  input wire [TROW_W-1:0] trow_ins_p3;  // with an install at P4, without a maintenance clear
  input wire [CL2_WAYS-1:0] clear_p3;  // ways that the P4 maintenance operation clears now
  input wire [CL2_PLRU_W-1:0] prow_cmp_p3;

  // OPERATION AT P4
  input wire v_p4;
  input wire req_p4;
  input wire [CL2_LA_W-1:0] line_p4;
  input wire set_eq_p3;
  input wire [CL2_SRC_W-1:0] part_p4;
  input wire evict_p4;
  input wire mvic_p4;  // a maintenance operation hands its own line to a victim entry
  input wire [TROW_W-1:0] trow_p4;
  input wire [DROW_W-1:0] drow_p4;
  input wire [DROW_W-1:0] drow_cmp_p3;

  // MSHR AND VICTIM TABLES
  input wire [CL2_MSHRS*CL2_LA_W-1:0] mshr_line_flat;
  input wire [CL2_MSHRS-1:0] mshr_valid;
  input wire [CL2_MSHRS-1:0] mshr_linked;
  input wire [CL2_MSHRS-1:0] mshr_tail;
  input wire mshr_p4_v;  // the operation at P4 updates MSHR mshr_p4
  input wire [CL2_MSHR_W-1:0] mshr_p4;
  input wire pin_p4;
  input wire [CL2_WAY_W-1:0] pin_way_p4;
  input wire retire_p4;
  input wire [CL2_MSHRS-1:0] mshr_pin_v;
  input wire [CL2_MSHRS*CL2_WAY_W-1:0] mshr_pin_way_flat;
  input wire [CL2_MSHRS-1:0] mshr_miss;
  input wire [CL2_MSHRS-1:0] mshr_sent;
  input wire [CL2_MSHRS-1:0] mshr_installed;
  input wire [CL2_VICTIMS*CL2_LA_W-1:0] vic_line_flat;
  input wire [CL2_VICTIMS-1:0] vic_valid;
  input wire [CL2_VICTIM_W-1:0] vic_free_idx;
  input wire [(CL2_NCORE+1)*CL2_WAYS-1:0] ctl_part_mask;

  // P3 RESULTS
  output reg [CL2_WAYS-1:0] hit_vec_p3;
  output wire hit_p3;
  output reg [CL2_WAY_W-1:0] hit_way_p3;
  output wire line_match_any_p3;
  output wire vic_match_any_p3;
  output wire vfix_p3;
  output wire [CL2_WAY_W-1:0] vway_p3;
  output wire vvalid_p3;

  // P4 RESULTS
  output wire hit_p4;
  output reg [CL2_WAY_W-1:0] hit_way_p4;
  output wire [CL2_DIR_W-1:0] hdir_p4;
  output reg [CL2_WAYS-1:0] pins_p4;
  output wire found_exact_p4;
  output wire busy_p4;
  output reg [CL2_MSHR_W-1:0] tail_p4;
  output reg merge_hit_p4;
  output reg [CL2_MSHR_W-1:0] merge_mshr_p4;
  output reg snooper_hit_p4;
  output reg [CL2_MSHR_W-1:0] snooper_p4;
  output wire vic_hit_p4;
  output reg vfix_p4;
  output reg [CL2_VICTIM_W-1:0] vic_hit_idx_p4;
  output reg [CL2_WAY_W-1:0] vway_p4;
  output reg vfound_p4;
  output wire vvalid_p4;
  output wire [CL2_LA_W-1:0] vline_p4;
  output wire [CL2_DIR_W-1:0] vdir_p4;
  output wire [CL2_NCORE-1:0] vholders_p4;

  integer w;
  integer m;

  // P3 TAG COMPARE
  always @(*) begin
    hit_way_p3 = {CL2_WAY_W{1'b0}};
    for (w = 0; w < CL2_WAYS; w = w + 1) begin
      hit_vec_p3[w] = trow_ins_p3[w*TAGE_W+CL2_TAG_W] && !clear_p3[w] &&
          (trow_ins_p3[w*TAGE_W+:CL2_TAG_W] == cl2_tag_of(line_p3));
      if (hit_vec_p3[w]) begin
        hit_way_p3 = w[CL2_WAY_W-1:0];
      end
    end
  end

  assign hit_p3 = |hit_vec_p3;

  // HIT DIRECTORY ENTRY
  // Selected at P3 with the one-hot hit vector, so the P4 decisions start
  // from a register. Without a hit it is the entry of way 0, as before.
  reg [CL2_DIR_W-1:0] hdir_p3;
  reg [CL2_DIR_W-1:0] hdir_q;

  always @(*) begin
    hdir_p3 = drow_cmp_p3[0+:CL2_DIR_W] & {CL2_DIR_W{!hit_p3}};
    for (w = 0; w < CL2_WAYS; w = w + 1) begin
      hdir_p3 = hdir_p3 | (drow_cmp_p3[w*CL2_DIR_W+:CL2_DIR_W] & {CL2_DIR_W{hit_vec_p3[w]}});
    end
  end

  always @(posedge clk) begin
    hdir_q <= hdir_p3;
  end

  // P2 SET MATCH AGAINST MSHRS
  // An MSHR allocated after P2 holds no pin before its own P4, so the set
  // match can be taken a cycle early.
  reg [CL2_MSHRS-1:0] set_match_p2;
  reg [CL2_MSHRS-1:0] set_match_p3;

  always @(*) begin
    for (m = 0; m < CL2_MSHRS; m = m + 1) begin
      set_match_p2[m] = mshr_valid[m] && (srsp_p2 || (m[CL2_MSHR_W-1:0] != mshr_p2)) &&
          (cl2_set_of(mshr_line_flat[m*CL2_LA_W+:CL2_LA_W]) == set_p2);
    end
  end

  always @(posedge clk) begin
    set_match_p3 <= set_match_p2;
  end

  // P2 LINE MATCH AGAINST MSHRS
  // The line is compared at P2 and registered, which keeps the table off the
  // AXI read launch at P3. An MSHR allocated after P2 belongs to a younger
  // operation and cannot be linked by this operation's P4. A by-way
  // operation finds its line only at P3 and is compared there. An entry
  // retired in the P2 cycle still counts for the read launch, which then
  // waits for P4 to defer it.
  reg [CL2_MSHRS-1:0] line_match_p2;
  reg [CL2_MSHRS-1:0] early_match_p3;
  reg early_any_p3;

  always @(*) begin
    for (m = 0; m < CL2_MSHRS; m = m + 1) begin
      if (relink_p4 && (m[CL2_MSHR_W-1:0] == mshr_p4)) begin
        line_match_p2[m] = mshr_valid[m] && (srsp_p2 || (m[CL2_MSHR_W-1:0] != mshr_p2)) &&
            (line_p4 == line_p2);
      end else begin
        line_match_p2[m] = mshr_valid[m] && (srsp_p2 || (m[CL2_MSHR_W-1:0] != mshr_p2)) &&
            (mshr_line_flat[m*CL2_LA_W+:CL2_LA_W] == line_p2);
      end
    end
  end

  always @(posedge clk) begin
    early_match_p3 <= line_match_p2;
    early_any_p3   <= |line_match_p2;
  end

  // P3 LINE MATCH AGAINST MSHRS AND VICTIMS
  reg [  CL2_MSHRS-1:0] line_match_p3;
  reg [CL2_VICTIMS-1:0] vic_match_p3;

  always @(*) begin
    for (m = 0; m < CL2_MSHRS; m = m + 1) begin
      if (first_way_p3) begin
        line_match_p3[m] = mshr_valid[m] && (srsp_p3 || (m[CL2_MSHR_W-1:0] != mshr_p3)) &&
            (mshr_line_flat[m*CL2_LA_W+:CL2_LA_W] == line_p3);
      end else begin
        line_match_p3[m] = mshr_valid[m] && early_match_p3[m];
      end
    end
    for (m = 0; m < CL2_VICTIMS; m = m + 1) begin
      vic_match_p3[m] = vic_valid[m] && (vic_line_flat[m*CL2_LA_W+:CL2_LA_W] == line_p3);
    end
  end

  // used only for requests, whose line is known at P2
  assign line_match_any_p3 = early_any_p3;
  assign vic_match_any_p3 = |vic_match_p3;

  // Victim allocated by the operation at P4, not yet in the victim table.
  assign vfix_p3 = (evict_p4 && (vline_p4 == line_p3)) || (mvic_p4 && (line_p4 == line_p3));

  // P3 VICTIM CHOICE
  // Pins come from the MSHR table, gathered at P2 and registered, plus the
  // ways the operations at P4 in the P2 and P3 cycles may pin. A way
  // released in those cycles counts as pinned until P4, where the exact
  // check corrects it.
  wire [CL2_SET_W-1:0] set_p4 = cl2_set_of(line_p4);
  // The partition mask is selected at P2. A request that found no way with
  // a mask written since is woken or replayed at P4.
  wire [ CL2_WAYS-1:0] mask_raw_p2 = ctl_part_mask[part_p2*CL2_WAYS+:CL2_WAYS];
  reg  [ CL2_WAYS-1:0] mask_p3;

  always @(posedge clk) begin
    mask_p3 <= (mask_raw_p2 == {CL2_WAYS{1'b0}}) ? {CL2_WAYS{1'b1}} : mask_raw_p2;
  end

  // A request at P4 that hit or found a way may pin it. One that found no
  // way pins nothing, and its vway_p4 of 15 must not count, because waiters
  // behind it would then see their last free way pinned and replay for ever.
  wire [CL2_WAY_W-1:0] ahead_way_p4 = hit_p4 ? hit_way_p4 : vway_p4;
  wire ahead_takes_p4 = hit_p4 || vfound_p4;
  wire ahead_pin_p4 = v_p4 && req_p4 && set_eq_p3 && ahead_takes_p4;
  wire ahead2_pin_p2 = v_p4 && req_p4 && (set_p4 == set_p2) && ahead_takes_p4;
  reg [CL2_WAYS-1:0] pins_p2;
  reg [CL2_WAYS-1:0] table_pins_p3;
  reg [CL2_WAYS-1:0] pins_p3;
  reg [CL2_WAYS-1:0] invalid_p3;

  always @(*) begin
    pins_p2 = {CL2_WAYS{1'b0}};
    for (m = 0; m < CL2_MSHRS; m = m + 1) begin
      if (set_match_p2[m] && mshr_pin_v[m]) begin
        pins_p2[mshr_pin_way_flat[m*CL2_WAY_W+:CL2_WAY_W]] = 1'b1;
      end
    end
    if (ahead2_pin_p2) begin
      pins_p2[ahead_way_p4] = 1'b1;
    end
  end

  always @(posedge clk) begin
    table_pins_p3 <= pins_p2;
  end

  always @(*) begin
    pins_p3 = table_pins_p3;
    if (ahead_pin_p4) begin
      pins_p3[ahead_way_p4] = 1'b1;
    end
    for (w = 0; w < CL2_WAYS; w = w + 1) begin
      invalid_p3[w] = !trow_ins_p3[w*TAGE_W+CL2_TAG_W] || clear_p3[w];
    end
  end

  wire vfound_p3;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CL2_PLRU_W-1:0] plru_unused_p3;  // the touch side is used at P4
  /* verilator lint_on UNUSEDSIGNAL */

  wire [CL2_WAYS-1:0] allowed_p3 = mask_p3 & ~pins_p3;

  cl2_plru u_plru_victim (
      .plru_bits     (prow_cmp_p3),
      .plru_allowed  (allowed_p3),
      .plru_invalid  (invalid_p3),
      .plru_touch_way({CL2_WAY_W{1'b0}}),
      .plru_victim   (vway_p3),
      .plru_found    (vfound_p3),
      .plru_updated  (plru_unused_p3)
  );

  // The victim valid bit is derived without the walk to keep the walk off
  // the data array command. The walk ends on an invalid way if an allowed
  // way is invalid, on a valid allowed way otherwise, and on the top way if
  // no way is allowed.
  assign vvalid_p3 = !(|(allowed_p3 & invalid_p3)) && (|allowed_p3 || !invalid_p3[CL2_WAYS-1]);

  // P3 TO P4 REGISTERS
  reg [CL2_WAYS-1:0] hit_vec_p4;
  reg [CL2_MSHRS-1:0] line_match_p4;
  reg [CL2_VICTIMS-1:0] vic_match_p4;
  reg [CL2_VICTIM_W-1:0] vfix_idx_p4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vfix_p4 <= 1'b0;
    end else begin
      vfix_p4 <= vfix_p3;
    end
  end

  // P4 PINS
  // Only the MSHR of the operation at P4 can change its pin before the next
  // cycle, so the other entries are gathered at P3 and that one is added
  // from its update. The result is the table of the next cycle, exactly.
  reg [CL2_WAYS-1:0] other_pins_p3;
  reg [CL2_WAYS-1:0] other_pins_p4;
  reg [CL2_WAYS-1:0] ahead_pins_p4;
  wire [CL2_WAY_W-1:0] ahead_way_now = mshr_pin_way_flat[mshr_p4*CL2_WAY_W+:CL2_WAY_W];
  wire [CL2_WAY_W-1:0] ahead_way_next = pin_p4 ? pin_way_p4 : ahead_way_now;
  wire ahead_pin_next = mshr_p4_v && set_match_p3[mshr_p4] &&
      (mshr_pin_v[mshr_p4] || pin_p4) && !retire_p4;

  always @(*) begin
    other_pins_p3 = {CL2_WAYS{1'b0}};
    for (m = 0; m < CL2_MSHRS; m = m + 1) begin
      if (set_match_p3[m] && mshr_pin_v[m] && !(mshr_p4_v && (m[CL2_MSHR_W-1:0] == mshr_p4))) begin
        other_pins_p3[mshr_pin_way_flat[m*CL2_WAY_W+:CL2_WAY_W]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    other_pins_p4 <= other_pins_p3;
    ahead_pins_p4 <= ahead_pin_next ? ({{(CL2_WAYS - 1) {1'b0}}, 1'b1} << ahead_way_next) :
        {CL2_WAYS{1'b0}};
  end

  always @(posedge clk) begin
    hit_vec_p4    <= hit_vec_p3;
    hit_way_p4    <= hit_way_p3;
    line_match_p4 <= line_match_p3;
    vic_match_p4  <= vic_match_p3;
    vway_p4       <= vway_p3;
    vfound_p4     <= vfound_p3;
    vfix_idx_p4   <= vic_free_idx;
  end

  // P4 STATE FROM THE TABLES
  wire [  CL2_MSHRS-1:0] linked_p4 = line_match_p4 & mshr_linked;
  wire [CL2_VICTIMS-1:0] vic_live_p4 = vic_match_p4 & vic_valid;
  wire [  CL2_MSHRS-1:0] merge_vec_p4 = line_match_p4 & mshr_miss & mshr_sent & ~mshr_installed;
  wire [  CL2_MSHRS-1:0] snooper_vec_p4 = line_match_p4 & mshr_linked & mshr_pin_v & ~mshr_miss;

  assign hit_p4     = |hit_vec_p4;
  assign busy_p4    = |linked_p4;
  assign vic_hit_p4 = |vic_live_p4 || vfix_p4;
  assign hdir_p4    = hdir_q;

  always @(*) begin
    pins_p4 = other_pins_p4 | ahead_pins_p4;
    tail_p4 = {CL2_MSHR_W{1'b0}};
    merge_mshr_p4 = {CL2_MSHR_W{1'b0}};
    merge_hit_p4 = 1'b0;
    snooper_p4 = {CL2_MSHR_W{1'b0}};
    snooper_hit_p4 = 1'b0;
    for (m = 0; m < CL2_MSHRS; m = m + 1) begin
      if (linked_p4[m] && mshr_tail[m]) begin
        tail_p4 = m[CL2_MSHR_W-1:0];
      end
      if (snooper_vec_p4[m]) begin
        snooper_p4     = m[CL2_MSHR_W-1:0];
        snooper_hit_p4 = 1'b1;
      end
      if (merge_vec_p4[m]) begin
        merge_mshr_p4 = m[CL2_MSHR_W-1:0];
        merge_hit_p4  = 1'b1;
      end
    end
    vic_hit_idx_p4 = vfix_idx_p4;
    for (m = 0; m < CL2_VICTIMS; m = m + 1) begin
      if (vic_live_p4[m]) begin
        vic_hit_idx_p4 = m[CL2_VICTIM_W-1:0];
      end
    end
  end

  // Exact way check, so a request that found no way at P3 only because of
  // the conservative pins replays instead of waiting.
  wire [CL2_WAYS-1:0] mask_raw_p4 = ctl_part_mask[part_p4*CL2_WAYS+:CL2_WAYS];
  wire [CL2_WAYS-1:0] mask_p4 = (mask_raw_p4 == {CL2_WAYS{1'b0}}) ? {CL2_WAYS{1'b1}} : mask_raw_p4;

  assign found_exact_p4 = |(mask_p4 & ~pins_p4);

  // P4 VICTIM ENTRY
  wire [TAGE_W-1:0] vent_p4 = trow_p4[vway_p4*TAGE_W+:TAGE_W];
  wire [CL2_NCORE-1:0] vowner_bit_p4 = vdir_p4[CL2_DIR_OWNER_V] ?
      ({{(CL2_NCORE - 1) {1'b0}}, 1'b1} << vdir_p4[CL2_DIR_OWNER_LSB+:CL2_CORE_W]) :
      {CL2_NCORE{1'b0}};

  assign vvalid_p4 = vent_p4[CL2_TAG_W];
  assign vdir_p4 = drow_p4[vway_p4*CL2_DIR_W+:CL2_DIR_W];
  assign vholders_p4 = vdir_p4[CL2_DIR_SHARER_LSB+:CL2_NCORE] | vowner_bit_p4;
  assign vline_p4 = cl2_line_of(cfg_bank_id, set_p4, vent_p4[CL2_TAG_W-1:0]);

endmodule
