// Copies the tag and directory arrays of every bank for the testbench's inclusion check.
module cl2_incl_chk #(
    parameter integer BANKS = 4,
    parameter integer SETS  = 512
) (
    input logic clk
);

  import cl2_ref_pkg::*;

  localparam integer WAYS = 16;
  localparam integer BANK_W = (BANKS > 1) ? $clog2(BANKS) : 0;
  localparam integer SET_W = $clog2(SETS);
  localparam integer TAG_W = CL2_LA_W - BANK_W - SET_W;
  localparam integer TAG_ENTRY_W = TAG_W + 1;  // {valid, tag}
  localparam integer TAG_ROW_W = WAYS * TAG_ENTRY_W;
  localparam integer DIR_ROW_W = WAYS * CL2_DIR_W;

  initial l2_view.bound = 1;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank

    // ROW FORMATS
    // A row of another width would be cut or padded without a warning, so
    // the check stops here instead of comparing garbage.
    initial begin
      int tag_bits = $bits(dut.g_bank[b].u_bank.u_pipe.u_rows.u_tag_ram.mem[0]);
      int dir_bits = $bits(dut.g_bank[b].u_bank.u_pipe.u_rows.u_dir_ram.mem[0]);
      if (tag_bits != TAG_ROW_W)
        $fatal(1, "cl2_incl_chk: bank %0d tag row %0d bits, %0d expected", b, tag_bits, TAG_ROW_W);
      if (dir_bits != DIR_ROW_W)
        $fatal(1, "cl2_incl_chk: bank %0d directory row %0d bits, %0d expected", b, dir_bits, DIR_ROW_W);
    end

    // CAPTURE
    always @(posedge clk) begin
      if (l2_view.capture[b]) begin
        for (int set = 0; set < SETS; set++) begin
          logic [TAG_ROW_W-1:0] tag_row;
          logic [DIR_ROW_W-1:0] dir_row;
          tag_row = dut.g_bank[b].u_bank.u_pipe.u_rows.u_tag_ram.mem[set];
          dir_row = dut.g_bank[b].u_bank.u_pipe.u_rows.u_dir_ram.mem[set];
          for (int way = 0; way < WAYS; way++) begin
            logic [TAG_ENTRY_W-1:0] entry;
            entry = tag_row[way*TAG_ENTRY_W+:TAG_ENTRY_W];
            if (entry[TAG_W]) l2_view.add(b, set, way, longint'(entry[TAG_W-1:0]), dir_row[way*CL2_DIR_W+:CL2_DIR_W]);
          end
        end
        l2_view.capture[b] = 0;
      end
    end
  end

endmodule

bind tb_top cl2_incl_chk #(
    .BANKS(BANKS),
    .SETS (SETS)
) u_cl2_incl_chk (.clk(clk));
