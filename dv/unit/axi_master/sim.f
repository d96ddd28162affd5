+incdir+rtl/include
rtl/mem/cl2_axi_master.v
dv/sva/cl2_axi_master_chk.sv
dv/unit/axi_master/axi_master_tb.sv
--top-module axi_master_tb
