[tasks]
entries
balance_prove
balance
balance_deep

[options]
entries: mode prove
entries: depth 2
balance_prove: mode prove
balance_prove: depth 2
balance: mode bmc
balance: depth 16
balance_deep: mode bmc
balance_deep: depth 17
timeout 1800

[engines]
entries: smtbmc yices
balance_prove: smtbmc yices
balance: abc bmc3
balance_deep: abc bmc3

[script]
entries: read_slang mrc_pkg.sv mrc_ram_1r1w.sv fakeregfile_128x64.sv mrc_ledger_pool.sv mrc_ledger_stream.sv mrc_ledger.sv mrc_ledger_formal.sv --top mrc_ledger_formal -G CHECK_BALANCE=0
balance_prove: read_slang mrc_pkg.sv mrc_ram_1r1w.sv fakeregfile_128x64.sv mrc_ledger_pool.sv mrc_ledger_stream.sv mrc_ledger.sv mrc_ledger_formal.sv --top mrc_ledger_formal -G NUM_STREAMS=1
balance: read_slang mrc_pkg.sv mrc_ram_1r1w.sv fakeregfile_128x64.sv mrc_ledger_pool.sv mrc_ledger_stream.sv mrc_ledger.sv mrc_ledger_formal.sv --top mrc_ledger_formal -G NUM_STREAMS=2 -G CHECK_ENTRIES=0
balance_deep: read_slang mrc_pkg.sv mrc_ram_1r1w.sv fakeregfile_128x64.sv mrc_ledger_pool.sv mrc_ledger_stream.sv mrc_ledger.sv mrc_ledger_formal.sv --top mrc_ledger_formal -G NUM_STREAMS=1 -G CHECK_ENTRIES=0 -G CHECK_INVARIANTS=0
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
