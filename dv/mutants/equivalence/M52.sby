[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang mrc_pkg.sv mrc_alloc_pkg.sv mrc_sqrt.sv mrc_div_iter.sv mrc_log2_rom.sv mrc_exp2_rom.sv mrc_alloc_split.sv mrc_alloc_budget.sv mrc_alloc_qp.sv mrc_alloc_commit.sv mrc_alloc_initqp.sv mrc_alloc.sv M52_agree.sv --top mrc_alloc
prep -top mrc_alloc
memory_map
opt_clean
setundef -undriven -anyseq

[files]
rtl/mrc_pkg.sv
rtl/mrc_alloc_pkg.sv
rtl/mrc_sqrt.sv
rtl/mrc_div_iter.sv
rtl/mrc_log2_rom.sv
rtl/mrc_exp2_rom.sv
rtl/mrc_alloc_split.sv
rtl/mrc_alloc_budget.sv
rtl/mrc_alloc_qp.sv
rtl/mrc_alloc_commit.sv
rtl/mrc_alloc_initqp.sv
rtl/mrc_alloc.sv
M52_agree.sv
