// Tag, directory and hint arrays with forwarding of P4 writes into younger operations.
module cl2_bank_rows #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512
) (
    clk,
    rst_n,
    init_done,
    init_set,
    v_p0,
    set_p0,
    set_p1,
    set_p2,
    set_p4,
    set_eq_p3,
    tag_we_p4,
    tag_way_p4,
    tag_entry_p4,
    tag_ins_we_p4,
    tag_ins_way_p4,
    tag_ins_entry_p4,
    dir_we_p4,
    dir_wrow_p4,
    hint_we_p4,
    hint_early_we_p4,
    hint_wrow_p4,
    trow_p2,
    mru_p2,
    trow_ins_p3,
    drow_cmp_p3,
    prow_cmp_p3,
    trow_p4,
    drow_p4,
    prow_p4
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
  localparam integer HROW_W = CL2_WAY_W + CL2_PLRU_W;

  // PORTS
  input wire clk;
  input wire rst_n;

  // INITIALIZATION
  input wire init_done;
  input wire [CL2_SET_W-1:0] init_set;

  // SETS OF THE OPERATIONS IN FLIGHT
  input wire v_p0;
  input wire [CL2_SET_W-1:0] set_p0;
  input wire [CL2_SET_W-1:0] set_p1;
  input wire [CL2_SET_W-1:0] set_p2;
  input wire [CL2_SET_W-1:0] set_p4;
  input wire set_eq_p3;  // registered, the operations at P3 and P4 share a set

  // WRITES AT P4
  input wire tag_we_p4;
  input wire [CL2_WAY_W-1:0] tag_way_p4;
  input wire [TAGE_W-1:0] tag_entry_p4;
  input wire tag_ins_we_p4;  // the install part of tag_we_p4, from registers only
  input wire [CL2_WAY_W-1:0] tag_ins_way_p4;
  input wire [TAGE_W-1:0] tag_ins_entry_p4;
  input wire dir_we_p4;
  input wire [DROW_W-1:0] dir_wrow_p4;
  input wire hint_we_p4;
  input wire hint_early_we_p4;  // the install part of hint_we_p4, from registers only
  input wire [HROW_W-1:0] hint_wrow_p4;  // {MRU way, pLRU bits}

  // ROWS
  output wire [TROW_W-1:0] trow_p2;  // without the writes of P3 and P4
  output wire [CL2_WAY_W-1:0] mru_p2;
  output wire [TROW_W-1:0] trow_ins_p3;  // includes an install at P4 only
  output wire [DROW_W-1:0] drow_cmp_p3;  // includes the P4 write of this cycle
  output wire [CL2_PLRU_W-1:0] prow_cmp_p3;  // includes an install at P4 only
  output reg [TROW_W-1:0] trow_p4;
  output reg [DROW_W-1:0] drow_p4;
  output wire [CL2_PLRU_W-1:0] prow_p4;

  function [TROW_W-1:0] patch_row;
    input [TROW_W-1:0] row;
    input [CL2_WAY_W-1:0] way;
    input [TAGE_W-1:0] entry;
    reg [TROW_W-1:0] result;
    begin
      result                     = row;
      result[way*TAGE_W+:TAGE_W] = entry;
      patch_row                  = result;
    end
  endfunction

  // Installs write one way of the tag row, known at issue, so younger
  // operations patch that way instead of taking the whole row.
  wire [TROW_W-1:0] tag_wrow_p4 = patch_row(trow_p4, tag_way_p4, tag_entry_p4);

  // ARRAYS
  // The hint row keeps the most recently used way beside the pLRU bits. Both
  // are written together and zeroed by the initialization.
  wire [TROW_W-1:0] tag_rdata;
  wire [DROW_W-1:0] dir_rdata;
  wire [HROW_W-1:0] hint_rdata;
  wire tag_en = !init_done || tag_we_p4 || v_p0;
  wire tag_we = !init_done || tag_we_p4;
  wire [CL2_SET_W-1:0] tag_addr = !init_done ? init_set : tag_we_p4 ? set_p4 : set_p0;
  wire [TROW_W-1:0] tag_wdata = !init_done ? {TROW_W{1'b0}} : tag_wrow_p4;

  cl2_ram_sp #(
      .DEPTH(SETS),
      .WIDTH(TROW_W)
  ) u_tag_ram (
      .clk  (clk),
      .en   (tag_en),
      .we   (tag_we),
      .addr (tag_addr),
      .wdata(tag_wdata),
      .rdata(tag_rdata)
  );

  cl2_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(DROW_W)
  ) u_dir_ram (
      .clk  (clk),
      .re   (v_p0 && init_done),
      .raddr(set_p0),
      .rdata(dir_rdata),
      .we   (!init_done || dir_we_p4),
      .waddr(init_done ? set_p4 : init_set),
      .wdata(init_done ? dir_wrow_p4 : {DROW_W{1'b0}})
  );

  cl2_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(HROW_W)
  ) u_plru_ram (
      .clk  (clk),
      .re   (v_p0 && init_done),
      .raddr(set_p0),
      .rdata(hint_rdata),
      .we   (!init_done || hint_we_p4),
      .waddr(init_done ? set_p4 : init_set),
      .wdata(init_done ? hint_wrow_p4 : {HROW_W{1'b0}})
  );

  // FORWARDING OF P4 WRITES INTO YOUNGER OPERATIONS
  reg tpat_v_p1, tpat_v_p2;
  reg [CL2_WAY_W-1:0] tpat_way_p1, tpat_way_p2;
  reg [TAGE_W-1:0] tpat_ent_p1, tpat_ent_p2;
  reg dfw_v_p1, dfw_v_p2;
  reg [DROW_W-1:0] dfw_p1, dfw_p2;
  reg hfw_v_p1, hfw_v_p2;
  reg [HROW_W-1:0] hfw_p1, hfw_p2;
  reg [TROW_W-1:0] trow_p3;
  wire [TROW_W-1:0] trow_cmp_p3;  // includes the P4 write of this cycle
  reg [DROW_W-1:0] drow_p3;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [HROW_W-1:0] hrow_p3;  // the MRU way is not used past P2
  /* verilator lint_on UNUSEDSIGNAL */
  reg [CL2_PLRU_W-1:0] plru_p4;

  wire tw_hit_p0 = tag_we_p4 && init_done && (set_p4 == set_p0);
  wire tw_hit_p1 = tag_we_p4 && (set_p4 == set_p1);
  wire tw_hit_p2 = tag_we_p4 && (set_p4 == set_p2);
  wire tw_hit_p3 = tag_we_p4 && set_eq_p3;
  wire dw_hit_p0 = dir_we_p4 && init_done && (set_p4 == set_p0);
  wire dw_hit_p1 = dir_we_p4 && (set_p4 == set_p1);
  wire dw_hit_p2 = dir_we_p4 && (set_p4 == set_p2);
  wire dw_hit_p3 = dir_we_p4 && set_eq_p3;
  wire hw_hit_p0 = hint_we_p4 && init_done && (set_p4 == set_p0);
  wire hw_hit_p1 = hint_we_p4 && (set_p4 == set_p1);
  wire hw_hit_p2 = hint_we_p4 && (set_p4 == set_p2);
  wire hw_hit_p3 = hint_we_p4 && set_eq_p3;
  wire hw_early_p3 = hint_early_we_p4 && set_eq_p3;

  wire [TROW_W-1:0] trow_eff_p2 = tpat_v_p2 ? patch_row(
      tag_rdata, tpat_way_p2, tpat_ent_p2
  ) : tag_rdata;
  wire [DROW_W-1:0] drow_eff_p2 = dfw_v_p2 ? dfw_p2 : dir_rdata;
  wire [HROW_W-1:0] hrow_eff_p2 = hfw_v_p2 ? hfw_p2 : hint_rdata;

  assign trow_p2 = trow_eff_p2;
  assign mru_p2 = hrow_eff_p2[CL2_PLRU_W+:CL2_WAY_W];

  // Rows at P3 including the P4 write in this very cycle. The pLRU row takes
  // only an install, which comes from registers. A grant at P4 never sits
  // directly ahead of a request, so the victim walk at P3 loses nothing.
  assign trow_cmp_p3 = tw_hit_p3 ? patch_row(trow_p3, tag_way_p4, tag_entry_p4) : trow_p3;
  assign trow_ins_p3 = (tag_ins_we_p4 && set_eq_p3) ?
      patch_row(trow_p3, tag_ins_way_p4, tag_ins_entry_p4) : trow_p3;
  assign drow_cmp_p3 = dw_hit_p3 ? dir_wrow_p4 : drow_p3;
  assign prow_cmp_p3 = hw_early_p3 ? hint_wrow_p4[CL2_PLRU_W-1:0] : hrow_p3[CL2_PLRU_W-1:0];
  assign prow_p4 = plru_p4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tpat_v_p1 <= 1'b0;
      tpat_v_p2 <= 1'b0;
      dfw_v_p1  <= 1'b0;
      dfw_v_p2  <= 1'b0;
      hfw_v_p1  <= 1'b0;
      hfw_v_p2  <= 1'b0;
    end else begin
      tpat_v_p1 <= tw_hit_p0;
      tpat_v_p2 <= tw_hit_p1 || tpat_v_p1;
      dfw_v_p1  <= dw_hit_p0;
      dfw_v_p2  <= dw_hit_p1 || dfw_v_p1;
      hfw_v_p1  <= hw_hit_p0;
      hfw_v_p2  <= hw_hit_p1 || hfw_v_p1;
    end
  end

  always @(posedge clk) begin
    tpat_way_p1 <= tag_way_p4;
    tpat_ent_p1 <= tag_entry_p4;
    tpat_way_p2 <= tw_hit_p1 ? tag_way_p4 : tpat_way_p1;
    tpat_ent_p2 <= tw_hit_p1 ? tag_entry_p4 : tpat_ent_p1;
    dfw_p1      <= dir_wrow_p4;
    dfw_p2      <= dw_hit_p1 ? dir_wrow_p4 : dfw_p1;
    hfw_p1      <= hint_wrow_p4;
    hfw_p2      <= hw_hit_p1 ? hint_wrow_p4 : hfw_p1;
    trow_p3     <= tw_hit_p2 ? patch_row(trow_eff_p2, tag_way_p4, tag_entry_p4) : trow_eff_p2;
    drow_p3     <= dw_hit_p2 ? dir_wrow_p4 : drow_eff_p2;
    hrow_p3     <= hw_hit_p2 ? hint_wrow_p4 : hrow_eff_p2;
    trow_p4     <= trow_cmp_p3;
    drow_p4     <= drow_cmp_p3;
    plru_p4     <= hw_hit_p3 ? hint_wrow_p4[CL2_PLRU_W-1:0] : hrow_p3[CL2_PLRU_W-1:0];
  end

endmodule
