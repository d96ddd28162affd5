+incdir+rtl/include
rtl/io/cl2_io_decerr.v
dv/sva/cl2_io_decerr_chk.sv
dv/unit/io_decerr/io_decerr_tb.sv
--top-module io_decerr_tb
