// Assertions for cl2_errlog.
module cl2_errlog_chk #(
    parameter int EVENT_W = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic               log_hit,
    input logic               log_take,
    input logic               log_clear,
    input logic               log_valid,
    input logic [        2:0] log_type,
    input logic [        7:0] log_syndrome,
    input logic [        1:0] log_bank,
    input logic [       37:0] log_line,
    input logic [EVENT_W-1:0] event_total,
    input logic               reg_write,
    input logic               select_overflow,
    input logic [        3:0] select_counter,
    input logic [       31:0] overflow,
    input logic [       31:0] counter_ecc_corr,
    input logic [       31:0] counter_ecc_uncorr,
    input logic [       31:0] counter_bus,
    input logic [       31:0] counter_protocol
);

  // Signals are passed one by one and combined inside the properties,
  // because an expression built outside a property is sampled after the
  // clock edge in Verilator.

  // TALLY AND DECODE
  a_hit_means_events :
  assert property (@(posedge clk) disable iff (!rst_n) log_hit == (event_total != '0))
  else $error("cl2_errlog: log decode and event tally disagree");

  // LOG
  a_log_needs_event :
  assert property (@(posedge clk) disable iff (!rst_n) !log_valid ##1 log_valid |-> $past(log_take))
  else $error("cl2_errlog: log filled without an event");

  a_log_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    log_valid && !log_clear |=> log_valid && $stable(
      {log_type, log_syndrome, log_bank, log_line}
  ))
  else $error("cl2_errlog: log changed while valid and not cleared");

  // COUNTS
  a_overflow_grows :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(reg_write && select_overflow) |=> overflow >= $past(
      overflow
  ))
  else $error("cl2_errlog: overflow count went down without a write");

  a_overflow_adds_unlogged :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(reg_write && select_overflow) |=> {1'b0, overflow} == (
      ({1'b0, $past(overflow)} + $past(event_total) - $past(log_take)) > 33'hFFFF_FFFF
      ? 33'hFFFF_FFFF : {1'b0, $past(overflow)} + $past(event_total) - $past(log_take)))
  else $error("cl2_errlog: overflow count added other than the events left out of the log");

  a_counters_grow :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(reg_write && (|select_counter)) |=> counter_ecc_corr >= $past(
      counter_ecc_corr
  ) && counter_ecc_uncorr >= $past(
      counter_ecc_uncorr
  ) && counter_bus >= $past(
      counter_bus
  ) && counter_protocol >= $past(
      counter_protocol
  ))
  else $error("cl2_errlog: an error counter went down without a write");

endmodule

bind cl2_errlog cl2_errlog_chk #(
    .EVENT_W(EVENT_W)
) u_cl2_errlog_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .log_hit           (log_hit),
    .log_take          (log_take),
    .log_clear         (log_clear),
    .log_valid         (log_valid_q),
    .log_type          (log_type_q),
    .log_syndrome      (log_syndrome_q),
    .log_bank          (log_bank_q),
    .log_line          (log_line_q),
    .event_total       (event_total_q),
    .reg_write         (ctl_reg_write),
    .select_overflow   (select_overflow),
    .select_counter    (select_counter),
    .overflow          (overflow_q),
    .counter_ecc_corr  (counter_q[CNT_ECC_CORR]),
    .counter_ecc_uncorr(counter_q[CNT_ECC_UNCORR]),
    .counter_bus       (counter_q[CNT_BUS_ERR]),
    .counter_protocol  (counter_q[CNT_PROTO_ERR])
);
