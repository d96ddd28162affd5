// Assertions for cl2_perf.
module cl2_perf_chk #(
    parameter int COUNTERS = 1,
    parameter int SLOTS = 76,
    parameter int LOW_W = 32,
    parameter int HIGH_W = 16
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    freeze,
    input logic                    clear,
    input logic                    write_counter,
    input logic                    decoded,
    input logic                    decoded_write,
    input logic                    reg_read,
    input logic                    reg_write,
    input logic [ SLOTS*LOW_W-1:0] low_flat,
    input logic [SLOTS*HIGH_W-1:0] high_flat,
    input logic [            31:0] rdata
);

  localparam int CNT_W = LOW_W + HIGH_W;

  // CONTROL
  a_clear_zeroes :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> low_flat == '0 && high_flat == '0)
  else $error("cl2_perf: a counter is not zero after CLEAR");

  a_frozen_still :
  assert property (@(posedge clk) disable iff (!rst_n) freeze && !reg_write |=> $stable(
      low_flat
  ) && $stable(
      high_flat
  ))
  else $error("cl2_perf: a counter moved while frozen");

  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(reg_read && reg_write))
  else $error("cl2_perf: read capture and write in one cycle");

  // A write lands two cycles after its setup phase, on the decode of that
  // setup phase.
  a_write_decoded :
  assert property (@(posedge clk) disable iff (!rst_n || COUNTERS == 0) reg_write |-> decoded_write && $past(
      decoded && decoded_write
  ))
  else $error("cl2_perf: write strobe without the decode of a write before it");

  a_rdata_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rdata))
  else $error("cl2_perf: read data unknown");

  // COUNTING
  // Without a write or clear a count moves by at most one per cycle, carry
  // included.
  // The count is written out in the property, because a wire declared here
  // is sampled after the clock edge in Verilator.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    a_step :
    assert property (@(posedge clk) disable iff (!rst_n)
      !write_counter && !clear |=> CNT_W'({high_flat[slot*HIGH_W+:HIGH_W],
        low_flat[slot*LOW_W+:LOW_W]} - $past(
        {high_flat[slot*HIGH_W+:HIGH_W], low_flat[slot*LOW_W+:LOW_W]}
    )) <= 1)
    else $error("cl2_perf: counter slot %0d moved by more than one", slot);
  end

endmodule

bind cl2_perf cl2_perf_chk #(
    .COUNTERS(HAS_COUNTERS),
    .SLOTS(SLOTS),
    .LOW_W(LOW_W),
    .HIGH_W(HIGH_W)
) u_cl2_perf_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .freeze       (freeze),
    .clear        (clear),
    .write_counter(write_counter),
    .decoded      (decoded),
    .decoded_write(decoded_write),
    .reg_read     (read_stage),
    .reg_write    (ctl_reg_write),
    .low_flat     (low_flat),
    .high_flat    (high_flat),
    .rdata        (prf_reg_rdata)
);
