+incdir+rtl/include
rtl/ctl/cl2_regs.v
dv/sva/cl2_regs_chk.sv
dv/unit/regs/regs_tb.sv
--top-module regs_tb
