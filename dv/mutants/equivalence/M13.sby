[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang mrc_pkg.sv mrc_ram_1r1w.sv fakeregfile_128x64.sv mrc_ledger_pool.sv mrc_ledger_stream.sv mrc_ledger.sv M13_agree.sv --top mrc_ledger
prep -top mrc_ledger
setundef -undriven -anyseq

[files]
rtl/mrc_pkg.sv
rtl/mrc_ram_1r1w.sv
formal/fakeregfile_128x64.sv
rtl/mrc_ledger_pool.sv
rtl/mrc_ledger_stream.sv
rtl/mrc_ledger.sv
M13_agree.sv
