[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang mrc_md_pkg.sv mrc_md_inv.sv M70_agree.sv --top mrc_md_inv
prep -top mrc_md_inv
setundef -undriven -anyseq

[files]
rtl/mrc_md_pkg.sv
rtl/mrc_md_inv.sv
M70_agree.sv
