[gold]
read_slang gold/rtl/mrc_pkg.sv gold/rtl/mrc_ram_1r1w.sv gold/rtl/mrc_ledger_pool.sv gold/rtl/mrc_ledger_stream.sv gold/rtl/mrc_ledger.sv macros/fakeregfile_128x64.sv --top mrc_ledger --blackboxed-module fakeregfile_128x64
prep -top mrc_ledger
memory_map
opt_clean

[gate]
read_slang gate/rtl/mrc_pkg.sv gate/rtl/mrc_ram_1r1w.sv gate/rtl/mrc_ledger_pool.sv gate/rtl/mrc_ledger_stream.sv gate/rtl/mrc_ledger.sv macros/fakeregfile_128x64.sv --top mrc_ledger --blackboxed-module fakeregfile_128x64
prep -top mrc_ledger
memory_map
opt_clean

[strategy sat]
use sat
depth 5
