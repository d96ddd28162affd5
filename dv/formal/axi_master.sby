[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 11
vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -f rtl/cl2.f cl2_axi_master_fv.sv --top cl2_axi_master_fv
prep -top cl2_axi_master_fv

[files]
rtl ../../rtl
cl2_axi_master_fv.sv
