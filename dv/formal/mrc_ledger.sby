[tasks]
bmc
short

[options]
mode bmc
bmc: depth 28
short: depth 28

[engines]
smtbmc bitwuzla

[script]
bmc: read_slang mrc_pkg.sv mrc_ram_1r1w.sv fakeregfile_128x64.sv mrc_ledger_pool.sv mrc_ledger_stream.sv mrc_ledger.sv mrc_ledger_formal.sv --top mrc_ledger_formal
short: read_slang mrc_pkg.sv mrc_ram_1r1w.sv fakeregfile_128x64.sv mrc_ledger_pool.sv mrc_ledger_stream.sv mrc_ledger.sv mrc_ledger_formal.sv --top mrc_ledger_formal -G WRITEBACK_LATENCY=4
prep -top mrc_ledger_formal
setundef -undriven -anyseq
setundef -anyseq

[files]
../../rtl/mrc_pkg.sv
../../rtl/mrc_ram_1r1w.sv
fakeregfile_128x64.sv
../../rtl/mrc_ledger_pool.sv
../../rtl/mrc_ledger_stream.sv
../../rtl/mrc_ledger.sv
mrc_ledger_formal.sv
