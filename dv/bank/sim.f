+incdir+rtl/include
+incdir+dv/bank
-y rtl/bank
-y rtl/lib
+libext+.v
dv/common/cl2_ref_pkg.sv
dv/bank/bank_tb_pkg.sv
dv/bank/tb_bank.sv
--top-module tb_bank
