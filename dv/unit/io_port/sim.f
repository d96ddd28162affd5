--timescale 1ns/1ps
+incdir+rtl/include
rtl/lib/cl2_fifo.v
rtl/lib/cl2_ram_1r1w.v
rtl/io/cl2_io_decode.v
rtl/io/cl2_io_step.v
rtl/io/cl2_io_age.v
rtl/io/cl2_io_rslot.v
rtl/io/cl2_io_rseq.v
rtl/io/cl2_io_rdata.v
rtl/io/cl2_io_rd.v
rtl/io/cl2_io_wctl.v
rtl/io/cl2_io_collect.v
rtl/io/cl2_io_wbuf.v
rtl/io/cl2_io_wr.v
rtl/io/cl2_io_queue.v
rtl/io/cl2_io_head.v
rtl/io/cl2_io_free.v
rtl/io/cl2_io_port.v
dv/sva/cl2_fifo_chk.sv
dv/sva/cl2_ram_1r1w_chk.sv
dv/sva/cl2_io_port_chk.sv
dv/common/cl2_axi_if.sv
dv/unit/io_port/io_bank_if.sv
dv/unit/io_port/io_sys_if.sv
dv/unit/io_port/io_port_tb_pkg.sv
dv/unit/io_port/tb_io_port.sv
--top-module tb_io_port
