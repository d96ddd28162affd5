--timescale 1ns/1ps
+incdir+rtl/include
+incdir+dv/common
-f rtl/cl2.f
dv/common/cl2_axi_if.sv
dv/common/cl2_ref_pkg.sv
dv/common/cl2_axi_pkg.sv
dv/unit/secded/secded_ref_pkg.sv
dv/common/cl2_ecc_pkg.sv
dv/top/cl2_sys_if.sv
dv/top/cl2_core_if.sv
dv/top/cl2_apb_if.sv
dv/top/cl2_l1_pkg.sv
dv/top/cl2_env_pkg.sv
dv/top/cl2_top_tests_pkg.sv
dv/top/cl2_io_agent_pkg.sv
dv/top/cl2_feat_tests_pkg.sv
dv/top/tb_top.sv
dv/sva/cl2_incl_chk.sv
dv/sva/cl2_ram_sp_chk.sv
dv/sva/cl2_ram_1r1w_chk.sv
dv/sva/cl2_fifo_chk.sv
dv/sva/cl2_data_array_chk.sv
dv/sva/cl2_bank_chk.sv
dv/sva/cl2_mshr_chk.sv
dv/sva/cl2_snoop_chk.sv
dv/sva/cl2_bank_match_chk.sv
dv/sva/cl2_ctrack_chk.sv
dv/sva/cl2_req_arb_chk.sv
dv/sva/cl2_core_adapter_chk.sv
dv/sva/cl2_xbar_chk.sv
dv/sva/cl2_axi_master_chk.sv
dv/sva/cl2_io_decerr_chk.sv
dv/sva/cl2_amo_alu_chk.sv
dv/sva/cl2_hit_wait_chk.sv
dv/sva/cl2_mshr_wait_chk.sv
dv/sva/cl2_regs_chk.sv
--top-module tb_top
