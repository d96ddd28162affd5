--timescale 1ns/1ps
+incdir+rtl/include
dv/common/cl2_ref_pkg.sv
dv/unit/ref_amo/ref_amo_tb.sv
--top-module ref_amo_tb
