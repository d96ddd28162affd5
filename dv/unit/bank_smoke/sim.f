+incdir+rtl/include
-y rtl/bank
-y rtl/lib
+libext+.v
dv/sva/cl2_bank_chk.sv
dv/sva/cl2_mshr_chk.sv
dv/sva/cl2_snoop_chk.sv
dv/sva/cl2_bank_match_chk.sv
dv/sva/cl2_ctrack_chk.sv
dv/unit/bank_smoke/tb_bank_smoke.sv
--top-module tb_bank_smoke
