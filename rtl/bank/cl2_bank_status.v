// Maintenance port take, scrub pass strobe and maintenance completion status.
module cl2_bank_status (
    clk,
    rst_n,
    arb_pick_valid,
    arb_pick_mnt,
    mnt_take,
    scrub_pass_count,
    bank_scrub_pass,
    pipe_p0_alloc,
    pipe_p0_alloc_mshr,
    pipe_p4_vic_alloc,
    pipe_p4_vic_idx,
    pipe_p4_mnt_vic,
    pipe_p4_mshr,
    pipe_p4_mnt_done,
    pipe_vic_rd_idx,
    vic_ecc_v,
    vic_ecc_uncorr,
    vic_ram_ecc_v,
    vic_ram_ecc_uncorr,
    vic_ram_ecc_idx,
    bank_mnt_done,
    bank_mnt_status
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PASS_W = 16;

  input wire clk;
  input wire rst_n;

  // MAINTENANCE PORT
  input wire arb_pick_valid;
  input wire arb_pick_mnt;
  output wire mnt_take;

  // SCRUBBER
  input wire [PASS_W-1:0] scrub_pass_count;  // zero without ECC
  output reg bank_scrub_pass;

  // OPERATIONS AND THEIR VICTIMS
  input wire pipe_p0_alloc;
  input wire [CL2_MSHR_W-1:0] pipe_p0_alloc_mshr;
  input wire pipe_p4_vic_alloc;
  input wire [CL2_VICTIM_W-1:0] pipe_p4_vic_idx;
  input wire pipe_p4_mnt_vic;
  input wire [CL2_MSHR_W-1:0] pipe_p4_mshr;
  input wire pipe_p4_mnt_done;

  // VICTIM READS WITH AN ECC EVENT
  input wire [CL2_VICTIM_W-1:0] pipe_vic_rd_idx;
  input wire vic_ecc_v;
  input wire vic_ecc_uncorr;
  input wire vic_ram_ecc_v;
  input wire vic_ram_ecc_uncorr;
  input wire [CL2_VICTIM_W-1:0] vic_ram_ecc_idx;

  // COMPLETION
  output reg bank_mnt_done;
  output reg [CL2_STATUS_W-1:0] bank_mnt_status;

  assign mnt_take = arb_pick_valid && arb_pick_mnt;

  // SCRUB PASS
  reg [PASS_W-1:0] pass_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_seen_q     <= {PASS_W{1'b0}};
      bank_scrub_pass <= 1'b0;
    end else begin
      pass_seen_q     <= scrub_pass_count;
      bank_scrub_pass <= scrub_pass_count != pass_seen_q;
    end
  end

  // MAINTENANCE STATUS
  // An operation ends when its MSHR retires, after the victim entry that
  // took its memory writes has sent the last W beat. An uncorrectable word
  // that the entry found while reading the line marks the operation's MSHR
  // and turns its status into ECC_ERR.
  reg [CL2_MSHR_W-1:0] vic_owner_q[0:CL2_VICTIMS-1];
  reg [CL2_VICTIMS-1:0] vic_mnt_q;
  reg [CL2_MSHRS-1:0] mnt_ecc_q;
  wire vic_bad = vic_ecc_v && vic_ecc_uncorr && vic_mnt_q[pipe_vic_rd_idx];
  wire vic_ram_bad = vic_ram_ecc_v && vic_ram_ecc_uncorr && vic_mnt_q[vic_ram_ecc_idx];

  always @(posedge clk) begin
    if (pipe_p4_vic_alloc) begin
      vic_owner_q[pipe_p4_vic_idx] <= pipe_p4_mshr;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vic_mnt_q       <= {CL2_VICTIMS{1'b0}};
      mnt_ecc_q       <= {CL2_MSHRS{1'b0}};
      bank_mnt_done   <= 1'b0;
      bank_mnt_status <= CL2_STATUS_OKAY;
    end else begin
      if (pipe_p4_vic_alloc) begin
        vic_mnt_q[pipe_p4_vic_idx] <= pipe_p4_mnt_vic;
      end
      if (pipe_p0_alloc) begin
        mnt_ecc_q[pipe_p0_alloc_mshr] <= 1'b0;
      end
      if (vic_bad) begin
        mnt_ecc_q[vic_owner_q[pipe_vic_rd_idx]] <= 1'b1;
      end
      if (vic_ram_bad) begin
        mnt_ecc_q[vic_owner_q[vic_ram_ecc_idx]] <= 1'b1;
      end
      bank_mnt_done   <= pipe_p4_mnt_done;
      bank_mnt_status <= mnt_ecc_q[pipe_p4_mshr] ? CL2_STATUS_ECC_ERR : CL2_STATUS_OKAY;
    end
  end

endmodule
