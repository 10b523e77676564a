[tasks]
latency

[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc yices

[script]
read_slang mrc_md_pkg.sv mrc_md_cost.sv mrc_md_cost_formal.sv --top mrc_md_cost_formal
prep -top mrc_md_cost_formal
flatten
opt_clean
memory_map
setundef -undriven -anyseq
setundef -anyseq

[files]
../../rtl/mrc_md_pkg.sv
../../rtl/mrc_md_cost.sv
mrc_md_cost_formal.sv
