+incdir+rtl/include
rtl/ctl/cl2_regs.v
rtl/ctl/cl2_errlog.v
rtl/ctl/cl2_perf.v
rtl/ctl/cl2_maint_walk.v
rtl/ctl/cl2_maint.v
dv/sva/cl2_regs_chk.sv
dv/sva/cl2_errlog_chk.sv
dv/sva/cl2_perf_chk.sv
dv/sva/cl2_maint_walk_chk.sv
dv/sva/cl2_maint_chk.sv
dv/unit/regs/regs_tb.sv
--top-module regs_tb
