+incdir+rtl/include
rtl/lib/cl2_ram_sp.v
rtl/lib/cl2_secded_enc.v
rtl/lib/cl2_secded_dec.v
rtl/bank/cl2_data_array.v
dv/sva/cl2_ram_sp_chk.sv
dv/sva/cl2_data_array_chk.sv
dv/unit/secded/secded_ref_pkg.sv
dv/unit/data_array/data_array_tb.sv
--top-module data_array_tb
