+incdir+rtl/include
rtl/lib/cl2_secded_enc.v
rtl/lib/cl2_secded_dec.v
dv/unit/secded/secded_ref_pkg.sv
dv/unit/secded/secded_tb.sv
--top-module secded_tb
