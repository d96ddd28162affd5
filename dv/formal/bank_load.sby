[tasks]
prove
reach

[options]
vcd off
prove: mode prove
reach: mode bmc
reach: depth 25

[engines]
prove: abc pdr
reach: abc bmc3

[script]
prove: read_slang -f rtl/cl2.f cl2_bank_load_fv.sv --top cl2_bank_load_fv -G SETS=2 -G HAS_ECC=0 -G HAS_ATOMICS=0 -G MSHRS=4
reach: read_slang -D CL2_FV_REACH -f rtl/cl2.f cl2_bank_load_fv.sv --top cl2_bank_load_fv -G SETS=2 -G HAS_ECC=0 -G HAS_ATOMICS=0 -G MSHRS=4
prep -top cl2_bank_load_fv

# The snoop assertion of the environment is left to bank_hit.sby.
prove: chformal -assert -remove cl2_bank_load_fv/* cl2_bank_load_fv/hit_* %d
reach: chformal -assert -assert2assume cl2_bank_load_fv/* cl2_bank_load_fv/reach_* %d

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
cl2_bank_load_fv.sv
