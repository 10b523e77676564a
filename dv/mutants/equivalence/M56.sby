[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang mrc_pkg.sv mrc_alloc_pkg.sv mrc_div_iter.sv mrc_exp2_rom.sv mrc_alloc_split.sv mrc_alloc_budget.sv M56_agree.sv --top mrc_alloc_budget
prep -top mrc_alloc_budget
memory_map
opt_clean
setundef -undriven -anyseq

[files]
rtl/mrc_pkg.sv
rtl/mrc_alloc_pkg.sv
rtl/mrc_div_iter.sv
rtl/mrc_exp2_rom.sv
rtl/mrc_alloc_split.sv
rtl/mrc_alloc_budget.sv
M56_agree.sv
