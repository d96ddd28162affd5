module cl2_data_array_chk #(
    parameter int SETS    = 512,
    parameter int HAS_ECC = 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    pipe_dcmd_valid,
    input logic                    pipe_dcmd_write,
    input logic [$clog2(SETS)-1:0] pipe_dcmd_set,
    input logic [             3:0] pipe_dcmd_way,
    input logic [             7:0] vic_take_poison,
    input logic                    dat_rd_valid,
    input logic                    dat_rd_corrected,
    input logic                    dat_rd_uncorrectable,
    input logic [             7:0] dat_rd_syndrome,
    input logic [             7:0] dat_rd_corr_word,
    input logic [             7:0] dat_rd_uncorr_word,
    input logic [             3:0] subbank_en
);

  // The command comes one cycle ahead of the access, and the result four
  // cycles after the access.
  localparam int READ_LATENCY = 5;

  // COMMAND
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(pipe_dcmd_valid))
  else $error("cl2_data_array: pipe_dcmd_valid unknown");

  a_command_known :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_dcmd_valid |-> !$isunknown(
      {pipe_dcmd_write, pipe_dcmd_set, pipe_dcmd_way}
  ))
  else $error("cl2_data_array: command fields unknown");

  a_one_subbank :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      subbank_en
  ) && ((subbank_en != 0) == $past(
      pipe_dcmd_valid
  )))
  else $error("cl2_data_array: sub-bank enables %b for valid %b", subbank_en, pipe_dcmd_valid);

  // POISON
  // Words are poisoned only by the write of a line taken from a victim
  // entry, in the cycle of that write.
  a_poison_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) vic_take_poison != 0 |-> $past(
      pipe_dcmd_valid && pipe_dcmd_write
  ))
  else $error("cl2_data_array: poison %h without a write", vic_take_poison);

  // READ LATENCY
  a_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_dcmd_valid && !pipe_dcmd_write |-> ##READ_LATENCY dat_rd_valid)
  else $error("cl2_data_array: read result missing five cycles after the command");

  a_no_spurious_result :
  assert property (@(posedge clk) disable iff (!rst_n) dat_rd_valid |-> $past(
      pipe_dcmd_valid && !pipe_dcmd_write, READ_LATENCY
  ))
  else $error("cl2_data_array: read result without a read command");

  // ERROR FLAGS
  a_flags_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !dat_rd_valid |-> !dat_rd_corrected && !dat_rd_uncorrectable && dat_rd_syndrome == 0)
  else $error("cl2_data_array: error flags without a read result");

  a_syndrome_matches_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    dat_rd_valid |-> ((dat_rd_syndrome != 0) == (dat_rd_corrected || dat_rd_uncorrectable)))
  else $error("cl2_data_array: syndrome %h disagrees with the error flags", dat_rd_syndrome);

  // WORD FLAGS
  a_word_flags_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !dat_rd_valid |-> dat_rd_corr_word == 0 && dat_rd_uncorr_word == 0)
  else $error("cl2_data_array: word flags %h %h without a read result", dat_rd_corr_word,
              dat_rd_uncorr_word);

  a_word_flags_summary :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dat_rd_corr_word != 0) == dat_rd_corrected && (dat_rd_uncorr_word != 0) == dat_rd_uncorrectable)
  else $error("cl2_data_array: word flags %h %h disagree with the line flags", dat_rd_corr_word,
              dat_rd_uncorr_word);

  a_word_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) (dat_rd_corr_word & dat_rd_uncorr_word) == 0)
  else $error("cl2_data_array: a word both corrected and uncorrectable");

  if (HAS_ECC == 0) begin : g_no_ecc
    a_no_flags :
    assert property (@(posedge clk) disable iff (!rst_n)
      !dat_rd_corrected && !dat_rd_uncorrectable && dat_rd_corr_word == 0 && dat_rd_uncorr_word == 0)
    else $error("cl2_data_array: error flag in a build without ECC");
  end

endmodule

bind cl2_data_array cl2_data_array_chk #(
    .SETS   (SETS),
    .HAS_ECC(HAS_ECC)
) u_cl2_data_array_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .pipe_dcmd_valid     (pipe_dcmd_valid),
    .pipe_dcmd_write     (pipe_dcmd_write),
    .pipe_dcmd_set       (pipe_dcmd_set),
    .pipe_dcmd_way       (pipe_dcmd_way),
    .vic_take_poison     (vic_take_poison),
    .dat_rd_valid        (dat_rd_valid),
    .dat_rd_corrected    (dat_rd_corrected),
    .dat_rd_uncorrectable(dat_rd_uncorrectable),
    .dat_rd_syndrome     (dat_rd_syndrome),
    .dat_rd_corr_word    (dat_rd_corr_word),
    .dat_rd_uncorr_word  (dat_rd_uncorr_word),
    .subbank_en          (subbank_en)
);
