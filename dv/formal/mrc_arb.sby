[tasks]
bmc
short
prove

[options]
bmc: mode bmc
bmc: depth 34
short: mode bmc
short: depth 24
prove: mode prove
~prove: timeout 900

[engines]
bmc: abc bmc3
short: smtbmc bitwuzla
prove: abc pdr

[script]
bmc: read_slang mrc_pkg.sv mrc_fifo.sv mrc_arb.sv mrc_arb_formal.sv --top mrc_arb_formal
short: read_slang mrc_pkg.sv mrc_fifo.sv mrc_arb.sv mrc_arb_formal.sv --top mrc_arb_formal -G FLIGHT_LATENCY=4
prove: read_slang mrc_pkg.sv mrc_fifo.sv mrc_arb.sv mrc_arb_formal.sv --top mrc_arb_formal
prep -top mrc_arb_formal
memory_map
setundef -undriven -anyseq
setundef -anyseq

[files]
../../rtl/mrc_pkg.sv
../../rtl/mrc_fifo.sv
../../rtl/mrc_arb.sv
mrc_arb_formal.sv
