[tasks]
bmc_ci
bmc
cover

[options]
bmc_ci: mode bmc
bmc_ci: depth 14
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -f rtl/cl2.f cl2_bank_hit_fv.sv --top cl2_bank_hit_fv -G SETS=2 -G HAS_ECC=0 -G HAS_ATOMICS=0
prep -top cl2_bank_hit_fv

[files]
rtl ../../rtl
cl2_bank_hit_fv.sv
