current_design cl2_top

set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk]

# PORT BUDGET
# 40% of the cycle outside and 60% inside, because the far side registers
# every port. Minimum delays stand for the far flop's clock-to-out on inputs
# and its hold time on outputs, 5% of the cycle each.
set max_port_delay [expr {0.40 * $clock_period}]
set min_input_delay [expr {0.05 * $clock_period}]
set min_output_delay [expr {-0.05 * $clock_period}]

# Every port is in exactly one group below. rst_n is timed as a data input.
set input_groups {
  {rst_n}
  {core_link_core_ready core_req_valid core_req_opcode core_req_addr core_req_txn
    core_req_amo_op core_req_amo_size core_req_amo_data core_snp_credit core_srsp_valid
    core_srsp_opcode core_srsp_addr core_srsp_stag core_srsp_txn core_srsp_last core_srsp_data
    core_rsp_credit core_ack_valid core_ack_ctag}
  {mem_axi_awready mem_axi_wready mem_axi_bvalid mem_axi_bid mem_axi_bresp mem_axi_arready
    mem_axi_rvalid mem_axi_rid mem_axi_rdata mem_axi_rresp mem_axi_rlast}
  {io_axi_awvalid io_axi_awid io_axi_awaddr io_axi_awlen io_axi_awsize io_axi_awburst
    io_axi_awlock io_axi_awcache io_axi_awprot io_axi_wvalid io_axi_wdata io_axi_wstrb
    io_axi_wlast io_axi_bready io_axi_arvalid io_axi_arid io_axi_araddr io_axi_arlen
    io_axi_arsize io_axi_arburst io_axi_arlock io_axi_arcache io_axi_arprot io_axi_rready}
  {apb_psel apb_penable apb_pwrite apb_paddr apb_pwdata apb_pstrb apb_pprot}
}
set output_groups {
  {irq}
  {core_link_l2_ready core_req_credit core_snp_valid core_snp_opcode core_snp_addr
    core_snp_stag core_srsp_credit core_rsp_valid core_rsp_opcode core_rsp_status core_rsp_txn
    core_rsp_ctag core_rsp_half core_rsp_last core_rsp_data core_ack_credit}
  {mem_axi_awvalid mem_axi_awid mem_axi_awaddr mem_axi_awlen mem_axi_awsize mem_axi_awburst
    mem_axi_awcache mem_axi_awprot mem_axi_wvalid mem_axi_wdata mem_axi_wstrb mem_axi_wlast
    mem_axi_bready mem_axi_arvalid mem_axi_arid mem_axi_araddr mem_axi_arlen mem_axi_arsize
    mem_axi_arburst mem_axi_arcache mem_axi_arprot mem_axi_rready}
  {io_axi_awready io_axi_wready io_axi_bvalid io_axi_bid io_axi_bresp io_axi_arready
    io_axi_rvalid io_axi_rid io_axi_rdata io_axi_rresp io_axi_rlast}
  {apb_prdata apb_pready apb_pslverr}
}

foreach group $input_groups {
  set ports [get_ports $group]
  set_input_delay -clock clk -max $max_port_delay $ports
  set_input_delay -clock clk -min $min_input_delay $ports
}
foreach group $output_groups {
  set ports [get_ports $group]
  set_output_delay -clock clk -max $max_port_delay $ports
  set_output_delay -clock clk -min $min_output_delay $ports
}

# INPUT TO OUTPUT PATHS
# The timing scripts fail on any path from an input port to an output port
# that is not listed here, as start and end bus.
#
# APB PREADY is low in the access phase only when its setup phase fell
# inside reset, so it is decoded from PSEL and PENABLE in the same cycle.
# PSLVERR is gated with PREADY. Both paths are two gates long and meet the
# 20% of the cycle that the port budget leaves them.
set cl2_feedthroughs {
  {apb_psel apb_pready}
  {apb_penable apb_pready}
  {apb_psel apb_pslverr}
  {apb_penable apb_pslverr}
}
