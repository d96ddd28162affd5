[tasks]
prove

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -f rtl/cl2.f cl2_dir_fv.sv --top cl2_dir_fv
prep -top cl2_dir_fv

[files]
rtl ../../rtl
cl2_dir_fv.sv
