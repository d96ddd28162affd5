+incdir+rtl/include
rtl/lib/cl2_fifo.v
dv/sva/cl2_fifo_chk.sv
dv/unit/fifo/fifo_tb.sv
--top-module fifo_tb
