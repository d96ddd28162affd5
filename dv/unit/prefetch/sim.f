+incdir+rtl/include
+incdir+dv/unit/prefetch
rtl/lib/cl2_fifo.v
rtl/pf/cl2_pf_train.v
rtl/pf/cl2_pf_gen.v
rtl/pf/cl2_pf_issue.v
rtl/pf/cl2_prefetch.v
dv/sva/cl2_fifo_chk.sv
dv/sva/cl2_prefetch_chk.sv
dv/unit/prefetch/pf_tb_pkg.sv
dv/unit/prefetch/tb_prefetch.sv
--top-module tb_prefetch
