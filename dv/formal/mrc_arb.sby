[tasks]
prove

[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc yices

[script]
read_slang mrc_pkg.sv mrc_fifo.sv mrc_arb.sv mrc_arb_formal.sv --top mrc_arb_formal
prep -top mrc_arb_formal
memory_map
setundef -undriven -anyseq
setundef -anyseq

[files]
../../rtl/mrc_pkg.sv
../../rtl/mrc_fifo.sv
../../rtl/mrc_arb.sv
mrc_arb_formal.sv
