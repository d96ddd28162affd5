[tasks]
prove
reach
fix

[options]
vcd off
prove: mode prove
prove: depth 50
fix: mode prove
fix: depth 30
reach: mode bmc
reach: depth 70

[engines]
prove: smtbmc yices
fix: smtbmc yices
reach: abc bmc3

[script]
prove: read_slang -f rtl/cl2.f cl2_bank_arb_fv.sv --top cl2_bank_arb_fv -G GAP_MAX=34
fix: read_slang -D CL2_FV_ERRORS -f rtl/cl2.f cl2_bank_arb_fv.sv --top cl2_bank_arb_fv
reach: read_slang -D CL2_FV_REACH -f rtl/cl2.f cl2_bank_arb_fv.sv --top cl2_bank_arb_fv -G GAP_MAX=34
prep -top cl2_bank_arb_fv
reach: chformal -assert -assert2assume cl2_bank_arb_fv/* cl2_bank_arb_fv/reach_* %d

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
cl2_bank_arb_fv.sv
