+incdir+rtl/include
rtl/bank/cl2_scrub.v
dv/sva/cl2_scrub_chk.sv
dv/unit/scrub/scrub_tb.sv
--top-module scrub_tb
