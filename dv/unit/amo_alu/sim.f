+incdir+rtl/include
rtl/bank/cl2_amo_alu.v
dv/sva/cl2_amo_alu_chk.sv
dv/unit/amo_alu/amo_alu_tb.sv
--top-module amo_alu_tb
