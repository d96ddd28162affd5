rtl/port/cl2_req_arb.v
dv/sva/cl2_req_arb_chk.sv
dv/unit/req_arb/tb_req_arb.sv
--top-module tb_req_arb
