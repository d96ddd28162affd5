[tasks]
prove: proof
prove_amo: proof amo
bmc_amo: amo
reach: target
reach_amo: target amo

[options]
vcd off
proof: mode prove
target: mode bmc
reach: depth 25
reach_amo: depth 40
bmc_amo: mode bmc
bmc_amo: depth 40

[engines]
proof: abc pdr
target: abc bmc3
bmc_amo: abc bmc3

[script]
prove: read_slang -f rtl/cl2.f cl2_bank_load_fv.sv --top cl2_bank_load_fv -G SETS=2 -G HAS_ECC=0 -G HAS_ATOMICS=0 -G MSHRS=4
prove_amo: read_slang -f rtl/cl2.f cl2_bank_load_fv.sv --top cl2_bank_load_fv -G SETS=2 -G HAS_ECC=0 -G HAS_ATOMICS=1 -G MSHRS=4
bmc_amo: read_slang -f rtl/cl2.f cl2_bank_load_fv.sv --top cl2_bank_load_fv -G SETS=2 -G HAS_ECC=0 -G HAS_ATOMICS=1 -G MSHRS=4
reach_amo: read_slang -D CL2_FV_REACH -f rtl/cl2.f cl2_bank_load_fv.sv --top cl2_bank_load_fv -G SETS=2 -G HAS_ECC=0 -G HAS_ATOMICS=1 -G MSHRS=4
reach: read_slang -D CL2_FV_REACH -f rtl/cl2.f cl2_bank_load_fv.sv --top cl2_bank_load_fv -G SETS=2 -G HAS_ECC=0 -G HAS_ATOMICS=0 -G MSHRS=4
prep -top cl2_bank_load_fv

# The snoop assertion of the environment is left to bank_hit.sby.
proof: chformal -assert -remove cl2_bank_load_fv/* cl2_bank_load_fv/hit_* %d
bmc_amo: chformal -assert -remove cl2_bank_load_fv/* cl2_bank_load_fv/hit_* %d
target: chformal -assert -assert2assume cl2_bank_load_fv/* cl2_bank_load_fv/reach_* %d
reach: chformal -remove cl2_bank_load_fv/reach_amo_result
reach_amo: chformal -remove cl2_bank_load_fv/reach_mnt_hit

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
