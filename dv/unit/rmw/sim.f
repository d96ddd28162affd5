+incdir+rtl/include
rtl/bank/cl2_amo_alu.v
rtl/bank/cl2_bank_rmw.v
dv/sva/cl2_amo_alu_chk.sv
dv/sva/cl2_bank_rmw_chk.sv
dv/unit/rmw/rmw_tb.sv
--top-module rmw_tb
