[tasks]
b1
b2
b4

[options]
vcd off
mode prove

[engines]
abc pdr -y

[script]
b1: read_slang -f rtl/cl2.f cl2_srsp_port_fv.sv --top cl2_srsp_port_fv -G BANKS=1
b2: read_slang -f rtl/cl2.f cl2_srsp_port_fv.sv --top cl2_srsp_port_fv -G BANKS=2
b4: read_slang -f rtl/cl2.f cl2_srsp_port_fv.sv --top cl2_srsp_port_fv -G BANKS=4
prep -top cl2_srsp_port_fv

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
cl2_srsp_port_fv.sv
