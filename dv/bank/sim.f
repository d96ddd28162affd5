+incdir+rtl/include
+incdir+dv/bank
-y rtl/bank
-y rtl/lib
+libext+.v
dv/sva/cl2_bank_chk.sv
dv/sva/cl2_mshr_chk.sv
dv/sva/cl2_snoop_chk.sv
dv/sva/cl2_bank_match_chk.sv
dv/sva/cl2_ctrack_chk.sv
dv/sva/cl2_data_array_chk.sv
dv/sva/cl2_bank_rmw_chk.sv
dv/sva/cl2_amo_alu_chk.sv
dv/sva/cl2_scrub_chk.sv
dv/sva/cl2_ram_sp_chk.sv
dv/sva/cl2_ram_1r1w_chk.sv
dv/common/cl2_ref_pkg.sv
dv/unit/secded/secded_ref_pkg.sv
dv/bank/bank_tb_pkg.sv
dv/bank/tb_bank.sv
--top-module tb_bank
