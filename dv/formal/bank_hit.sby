[tasks]
prove: proof small
prove_m32: proof
bmc: bounded short small
chain: bounded small
reach: target bounded short
reach_wake: target bounded short

[options]
vcd off
proof: mode prove
bounded: mode bmc
short: depth 25
chain: depth 22

[engines]
proof: abc pdr
bounded: abc bmc3

[script]
target: read_slang -D CL2_FV_REACH -f rtl/cl2.f cl2_bank_hit_fv.sv --top cl2_bank_hit_fv -G SETS=2 -G HAS_ECC=0 -G HAS_ATOMICS=0 -G MSHRS=4
prove_m32: read_slang -f rtl/cl2.f cl2_bank_hit_fv.sv --top cl2_bank_hit_fv -G SETS=2 -G HAS_ECC=0 -G HAS_ATOMICS=0 -G MSHRS=32
small: read_slang -f rtl/cl2.f cl2_bank_hit_fv.sv --top cl2_bank_hit_fv -G SETS=2 -G HAS_ECC=0 -G HAS_ATOMICS=0 -G MSHRS=4
prep -top cl2_bank_hit_fv

# assertions kept by each task
proof: chformal -assert -remove cl2_bank_hit_fv/* cl2_bank_hit_fv/hit_* %d
bmc: chformal -assert -remove cl2_bank_hit_fv/chain_*
chain: chformal -assert -remove cl2_bank_hit_fv/* cl2_bank_hit_fv/chain_* %d
reach: chformal -remove cl2_bank_hit_fv/reach_chain_wake
reach_wake: chformal -remove cl2_bank_hit_fv/reach_first_beat
target: chformal -assert -assert2assume cl2_bank_hit_fv/* cl2_bank_hit_fv/reach_* %d

# The AIGER writer takes no x bits, so memories are mapped here. An x bit of
# the harness becomes 0, as in the SMT flow, and an x or undriven bit of the
# RTL becomes a free input. Flops without a reset value get a free start
# value before any optimization, which would otherwise turn a held choice of
# the solver into a free input in every cycle.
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
cl2_bank_hit_fv.sv
