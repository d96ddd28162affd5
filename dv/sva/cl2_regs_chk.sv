// Assertions for cl2_regs.
module cl2_regs_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic        pready,
    input logic        pslverr,
    input logic [31:0] prdata,
    input logic        irq,
    input logic [ 6:0] int_status,
    input logic [ 6:0] int_enable,
    input logic        ctl_mask_write
);

  // APB PROTOCOL
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("cl2_regs: PENABLE without PSEL");

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("cl2_regs: setup phase not followed by access phase");

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(
      {paddr, pwrite}
  ))
  else $error("cl2_regs: address or direction changed between setup and access");

  // PWDATA and PSTRB carry nothing in a read
  a_write_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable && pwrite |=> $stable(
      {pwdata, pstrb}
  ))
  else $error("cl2_regs: write data or strobes changed between setup and access");

  a_access_ends :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |=> !penable)
  else $error("cl2_regs: access phase longer than one cycle with PREADY high");

  // SLAVE RESPONSE
  // Offsets 0x400 to 0x7FF answer after one wait state, all others at once.
  a_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable && paddr[11:10] != 2'b01
    |=> pready)
  else $error("cl2_regs: wait state after a setup phase out of reset");

  a_counter_wait :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable && paddr[11:10] == 2'b01
    |=> !pready ##1 pready)
  else $error("cl2_regs: a counter access without exactly one wait state");

  a_two_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && !pready ##1 psel && penable && !pready |=> pready)
  else $error("cl2_regs: more than two wait states");

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("cl2_regs: PREADY outside an access phase");

  // No transfer is accepted while the block is in reset.
  always @(posedge clk) begin
    if (!rst_n) begin
      a_ready_in_reset :
      assert (!pready)
      else $error("cl2_regs: PREADY high in reset");
    end
  end

  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable)
  else $error("cl2_regs: PSLVERR outside an access phase");

  a_read_data_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(psel && penable && !pwrite) |-> prdata == 32'd0)
  else $error("cl2_regs: PRDATA driven outside a read access");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {pready, pslverr, prdata, irq, ctl_mask_write}
  ))
  else $error("cl2_regs: output unknown");

  // INTERRUPT
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == $past(|(int_status & int_enable)))
  else $error("cl2_regs: irq does not follow INT_STATUS and INT_ENABLE by one cycle");

  a_mask_write_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_mask_write |-> $past(
      psel && penable && pwrite && pready && !pslverr
  ))
  else $error("cl2_regs: mask write pulse without an APB write that was answered OKAY");

endmodule

bind cl2_regs cl2_regs_chk u_cl2_regs_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .psel          (apb_psel),
    .penable       (apb_penable),
    .pwrite        (apb_pwrite),
    .paddr         (apb_paddr),
    .pwdata        (apb_pwdata),
    .pstrb         (apb_pstrb),
    .pready        (apb_pready),
    .pslverr       (apb_pslverr),
    .prdata        (apb_prdata),
    .irq           (irq),
    .int_status    (int_status_q),
    .int_enable    (int_enable_q),
    .ctl_mask_write(ctl_mask_write)
);
