// Selection of the data array ECC event and the raw strobes of the bank's performance events.
module cl2_bank_collect (
    rsp_ecc_v,
    rsp_ecc_uncorr,
    rsp_ecc_syndrome,
    rsp_ecc_line,
    vic_ecc_v,
    vic_ecc_uncorr,
    vic_ecc_syndrome,
    vic_ecc_line,
    pipe_cap_ecc_v,
    pipe_cap_ecc_uncorr,
    pipe_cap_ecc_syndrome,
    pipe_cap_ecc_line,
    mrg_ecc_v,
    mrg_ecc_uncorr,
    mrg_ecc_syndrome,
    mrg_ecc_line,
    array_evt_v,
    array_evt_uncorr,
    array_evt_syndrome,
    array_evt_line,
    bank_aw_valid,
    axm_aw_ready,
    bank_snp_valid,
    bank_snp_core,
    xbar_snp_ready,
    pipe_p4_snp_close,
    pipe_p4_vic_upd_data,
    pipe_p4_snp_close_idx,
    aw_evt,
    snp_evt,
    snp_data_evt
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ECC EVENTS OF DATA ARRAY READS
  input wire rsp_ecc_v;
  input wire rsp_ecc_uncorr;
  input wire [CL2_SYNDROME_W-1:0] rsp_ecc_syndrome;
  input wire [CL2_LA_W-1:0] rsp_ecc_line;
  input wire vic_ecc_v;
  input wire vic_ecc_uncorr;
  input wire [CL2_SYNDROME_W-1:0] vic_ecc_syndrome;
  input wire [CL2_LA_W-1:0] vic_ecc_line;
  input wire pipe_cap_ecc_v;
  input wire pipe_cap_ecc_uncorr;
  input wire [CL2_SYNDROME_W-1:0] pipe_cap_ecc_syndrome;
  input wire [CL2_LA_W-1:0] pipe_cap_ecc_line;
  input wire mrg_ecc_v;
  input wire mrg_ecc_uncorr;
  input wire [CL2_SYNDROME_W-1:0] mrg_ecc_syndrome;
  input wire [CL2_LA_W-1:0] mrg_ecc_line;

  // DATA ARRAY ERROR PORT
  output wire array_evt_v;
  output wire array_evt_uncorr;
  output wire [CL2_SYNDROME_W-1:0] array_evt_syndrome;
  output wire [CL2_LA_W-1:0] array_evt_line;

  // WRITEBACKS AND SNOOPS
  input wire bank_aw_valid;
  input wire axm_aw_ready;
  input wire bank_snp_valid;
  input wire [CL2_CORE_W-1:0] bank_snp_core;
  input wire [CL2_NCORE-1:0] xbar_snp_ready;
  input wire pipe_p4_snp_close;
  input wire pipe_p4_vic_upd_data;
  input wire [CL2_STAG_IDX_W-1:0] pipe_p4_snp_close_idx;

  // EVENT STROBES
  output wire aw_evt;
  output wire snp_evt;
  output wire snp_data_evt;

  // ARRAY EVENT
  // The data array is read once a cycle, so at most one reader reports.
  assign array_evt_v = rsp_ecc_v || vic_ecc_v || pipe_cap_ecc_v || mrg_ecc_v;
  assign array_evt_uncorr = rsp_ecc_v ? rsp_ecc_uncorr : vic_ecc_v ? vic_ecc_uncorr :
      pipe_cap_ecc_v ? pipe_cap_ecc_uncorr : mrg_ecc_uncorr;
  assign array_evt_syndrome = rsp_ecc_v ? rsp_ecc_syndrome : vic_ecc_v ? vic_ecc_syndrome :
      pipe_cap_ecc_v ? pipe_cap_ecc_syndrome : mrg_ecc_syndrome;
  assign array_evt_line = rsp_ecc_v ? rsp_ecc_line : vic_ecc_v ? vic_ecc_line :
      pipe_cap_ecc_v ? pipe_cap_ecc_line : mrg_ecc_line;

  // PERFORMANCE STROBES
  // Snoop entries from CL2_MSHRS up belong to victims and are not counted.
  assign aw_evt = bank_aw_valid && axm_aw_ready;
  assign snp_evt = bank_snp_valid && xbar_snp_ready[bank_snp_core];
  assign snp_data_evt = pipe_p4_snp_close && pipe_p4_vic_upd_data &&
      !pipe_p4_snp_close_idx[CL2_MSHR_W];

endmodule
