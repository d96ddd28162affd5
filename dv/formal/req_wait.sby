[tasks]
prove

[options]
vcd off
mode prove

[engines]
abc pdr

[script]
read_slang -f rtl/cl2.f cl2_req_wait_fv.sv --top cl2_req_wait_fv -G GAP_MAX=34 -G PASS_MAX=2 -G WAIT_MAX=105
prep -top cl2_req_wait_fv

# memories, x bits and start values as in bank_hit.sby
flatten
async2sync
formalff -clk2ff -ff2anyinit
memory_map -formal
opt -fast
techmap
opt -fast
setundef -zero a:src=*_fv.sv*
setundef -undriven -anyseq

[files]
rtl ../../rtl
cl2_req_wait_fv.sv
