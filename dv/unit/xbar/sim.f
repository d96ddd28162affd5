+incdir+rtl/include
rtl/port/cl2_req_arb.v
rtl/port/cl2_xbar.v
dv/sva/cl2_req_arb_chk.sv
dv/sva/cl2_xbar_chk.sv
dv/unit/xbar/tb_xbar.sv
--top-module tb_xbar
