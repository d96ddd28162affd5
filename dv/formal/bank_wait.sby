[tasks]
prove

[options]
vcd off
mode prove

[engines]
abc pdr

[script]
read_slang -f rtl/cl2.f cl2_bank_wait_fv.sv --top cl2_bank_wait_fv -G SETS=2 -G HAS_ECC=0 -G HAS_ATOMICS=0 -G MSHRS=4 -G GAP_MAX=45 -G PASS_MAX=2 -G WAIT_MAX=138 -G BEAT_MAX=146
prep -top cl2_bank_wait_fv

# The request-slot and wait properties are proved on the arbiters alone
# (bank_arb.sby) and assumed here. The other harness assertions are left to
# bank_hit.sby.
chformal -assert -assert2assume cl2_bank_wait_fv/wait_open_gap cl2_bank_wait_fv/wait_passed cl2_bank_wait_fv/wait_p0
chformal -assert -remove cl2_bank_wait_fv/* cl2_bank_wait_fv/wait_* %d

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
cl2_bank_wait_fv.sv
