+incdir+rtl/include
rtl/lib/cl2_ram_1r1w.v
rtl/port/cl2_credit_return.v
rtl/port/cl2_req_pool.v
rtl/port/cl2_rsp_queue.v
rtl/port/cl2_snp_queue.v
rtl/port/cl2_srsp_fifo.v
rtl/port/cl2_core_adapter.v
rtl/port/cl2_req_arb.v
rtl/port/cl2_xbar.v
dv/sva/cl2_req_arb_chk.sv
dv/sva/cl2_core_adapter_chk.sv
dv/sva/cl2_xbar_chk.sv
dv/unit/port/tb_port.sv
--top-module tb_port
