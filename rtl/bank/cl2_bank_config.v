// Registered copies of the bank's static configuration inputs.
module cl2_bank_config (
    clk,
    rst_n,
    cfg_bank_id,
    ctl_part_mask,
    ctl_mask_write,
    ctl_scrub_interval,
    bank_id_q,
    part_mask_q,
    mask_write_q,
    scrub_interval_q
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  `include "cl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer MASK_W = (CL2_NCORE + 1) * CL2_WAYS;  // cores and the I/O port

  input wire clk;
  input wire rst_n;

  // FROM THE TOP LEVEL AND THE REGISTER BLOCK
  input wire [CL2_BANK_ID_W-1:0] cfg_bank_id;
  input wire [MASK_W-1:0] ctl_part_mask;
  input wire ctl_mask_write;
  input wire [CL2_SCRUB_INTERVAL_W-1:0] ctl_scrub_interval;

  // TO THE BANK UNITS
  output reg [CL2_BANK_ID_W-1:0] bank_id_q;
  output reg [MASK_W-1:0] part_mask_q;
  output reg mask_write_q;
  output reg [CL2_SCRUB_INTERVAL_W-1:0] scrub_interval_q;

  // The mask write strobe takes the same delay as the masks. A miss woken by
  // the strobe then replays under the new mask.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_id_q        <= {CL2_BANK_ID_W{1'b0}};
      part_mask_q      <= {MASK_W{1'b0}};
      mask_write_q     <= 1'b0;
      scrub_interval_q <= {CL2_SCRUB_INTERVAL_W{1'b0}};
    end else begin
      bank_id_q        <= cfg_bank_id;
      part_mask_q      <= ctl_part_mask;
      mask_write_q     <= ctl_mask_write;
      scrub_interval_q <= ctl_scrub_interval;
    end
  end

endmodule
