// Wake-up of MSHR entries that wait on a victim entry, a way or a predecessor.
module cl2_mshr_wake #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512
) (
    wait_victim_vec,
    wait_take_vec,
    wait_way_vec,
    wait_mshr_vec,
    wait_victim_flat,
    wait_mshr_flat,
    line_flat,
    pin_vec,
    fill_done_vec,
    fill_err_vec,
    retire,
    retire_idx,
    vic_valid,
    vic_takeable,
    vic_retire,
    ctl_mask_write,
    wake_victim,
    wake_way,
    way_unneeded,
    wake_pred
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most unused here
  /* verilator lint_off UNUSEDSIGNAL */  // the bank hash ignores bank bits above the bank count
  `include "cl2_defs.vh"
  `include "cl2_geom.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  // PORTS
  input wire [CL2_MSHRS-1:0] wait_victim_vec;
  input wire [CL2_MSHRS-1:0] wait_take_vec;  // waits to take the victim data
  input wire [CL2_MSHRS-1:0] wait_way_vec;
  input wire [CL2_MSHRS-1:0] wait_mshr_vec;
  input wire [CL2_MSHRS*CL2_VICTIM_W-1:0] wait_victim_flat;
  input wire [CL2_MSHRS*CL2_MSHR_W-1:0] wait_mshr_flat;
  input wire [CL2_MSHRS*CL2_LA_W-1:0] line_flat;
  input wire [CL2_MSHRS-1:0] pin_vec;
  input wire [CL2_MSHRS-1:0] fill_done_vec;
  input wire [CL2_MSHRS-1:0] fill_err_vec;
  input wire retire;
  input wire [CL2_MSHR_W-1:0] retire_idx;
  input wire [CL2_VICTIMS-1:0] vic_valid;
  input wire [CL2_VICTIMS-1:0] vic_takeable;
  input wire vic_retire;
  input wire ctl_mask_write;
  output reg [CL2_MSHRS-1:0] wake_victim;
  output reg [CL2_MSHRS-1:0] wake_way;
  output reg [CL2_MSHRS-1:0] way_unneeded;  // a failed fill installs nothing
  output reg [CL2_MSHRS-1:0] wake_pred;

  // PIN RELEASE
  wire pin_release = retire && pin_vec[retire_idx];
  wire [CL2_SET_W-1:0] release_set = cl2_set_of(line_flat[retire_idx*CL2_LA_W+:CL2_LA_W]);

  // PER-ENTRY RULES
  reg [CL2_VICTIM_W-1:0] victim;
  reg same_set;
  integer j;

  always @(*) begin
    for (j = 0; j < CL2_MSHRS; j = j + 1) begin
      victim = wait_victim_flat[j*CL2_VICTIM_W+:CL2_VICTIM_W];
      same_set = pin_release && (cl2_set_of(line_flat[j*CL2_LA_W+:CL2_LA_W]) == release_set);

      // victim retired, its data can be taken, or the old tag of its line has
      // been replaced
      wake_victim[j] = wait_victim_vec[j] && (!vic_valid[victim] ||
          (wait_take_vec[j] && vic_takeable[victim]) || (!wait_take_vec[j] && same_set));

      // way released in the set, victim entry freed or mask written
      wake_way[j] = wait_way_vec[j] && (vic_retire || ctl_mask_write || same_set);

      way_unneeded[j] = wait_way_vec[j] && fill_done_vec[j] && fill_err_vec[j] && !pin_vec[j];

      wake_pred[j] = retire && wait_mshr_vec[j] &&
          (wait_mshr_flat[j*CL2_MSHR_W+:CL2_MSHR_W] == retire_idx);
    end
  end

endmodule
