+incdir+rtl/include
rtl/lib/cl2_rst_sync.v
dv/unit/rst_sync/rst_sync_tb.sv
--top-module rst_sync_tb
