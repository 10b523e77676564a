[tasks]
bmc
entries
balance
balance_deep

[options]
mode bmc
bmc: depth 28
entries: depth 24
balance: depth 16
balance_deep: depth 17
timeout 900

[engines]
abc bmc3

[script]
bmc: read_slang mrc_pkg.sv mrc_ram_1r1w.sv fakeregfile_128x64.sv mrc_ledger_pool.sv mrc_ledger_stream.sv mrc_ledger.sv mrc_ledger_formal.sv --top mrc_ledger_formal
entries: read_slang mrc_pkg.sv mrc_ram_1r1w.sv fakeregfile_128x64.sv mrc_ledger_pool.sv mrc_ledger_stream.sv mrc_ledger.sv mrc_ledger_formal.sv --top mrc_ledger_formal -G WRITEBACK_LATENCY=4 -G CHECK_BALANCE=0
balance: read_slang mrc_pkg.sv mrc_ram_1r1w.sv fakeregfile_128x64.sv mrc_ledger_pool.sv mrc_ledger_stream.sv mrc_ledger.sv mrc_ledger_formal.sv --top mrc_ledger_formal -G WRITEBACK_LATENCY=1 -G NUM_STREAMS=2 -G CHECK_ENTRIES=0
balance_deep: read_slang mrc_pkg.sv mrc_ram_1r1w.sv fakeregfile_128x64.sv mrc_ledger_pool.sv mrc_ledger_stream.sv mrc_ledger.sv mrc_ledger_formal.sv --top mrc_ledger_formal -G WRITEBACK_LATENCY=1 -G NUM_STREAMS=1 -G CHECK_ENTRIES=0
prep -top mrc_ledger_formal
memory_map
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
