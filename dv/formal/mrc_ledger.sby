[tasks]
entries
entries_small
slots
members
owed
balance_prove
balance
balance_deep

[options]
entries: mode prove
entries: depth 2
entries_small: mode prove
entries_small: depth 2
slots: mode prove
slots: depth 2
members: mode prove
members: depth 2
owed: mode prove
owed: depth 2
balance_prove: mode prove
balance_prove: depth 2
balance: mode bmc
balance: depth 16
balance_deep: mode bmc
balance_deep: depth 17
timeout 1800

[engines]
entries: smtbmc yices
entries_small: smtbmc yices
slots: smtbmc yices
members: smtbmc yices
owed: smtbmc yices
balance_prove: smtbmc yices
balance: abc bmc3
balance_deep: abc bmc3

[script]
entries: read_slang mrc_pkg.sv mrc_ram_1r1w.sv fakeregfile_128x64.sv mrc_ledger_pool.sv mrc_ledger_stream.sv mrc_ledger.sv mrc_ledger_formal.sv --top mrc_ledger_formal -G CHECK_BALANCE=0
entries_small: read_slang mrc_pkg.sv mrc_ram_1r1w.sv fakeregfile_128x64.sv mrc_ledger_pool.sv mrc_ledger_stream.sv mrc_ledger.sv mrc_ledger_formal.sv --top mrc_ledger_formal -G NUM_STREAMS=1 -G LEDGER_DEPTH=2 -G CHECK_BALANCE=0
slots: read_slang mrc_pkg.sv mrc_ram_1r1w.sv fakeregfile_128x64.sv mrc_ledger_pool.sv mrc_ledger_stream.sv mrc_ledger.sv mrc_ledger_formal.sv --top mrc_ledger_formal -G NUM_STREAMS=1 -G LEDGER_DEPTH=2 -G CHECK_BALANCE=0 -G CHECK_SLOTS=1
members: read_slang mrc_pkg.sv mrc_ram_1r1w.sv fakeregfile_128x64.sv mrc_ledger_pool.sv mrc_ledger_stream.sv mrc_ledger.sv mrc_ledger_formal.sv --top mrc_ledger_formal -G NUM_STREAMS=1 -G LEDGER_DEPTH=2 -G CHECK_BALANCE=0 -G CHECK_SLOTS=1
owed: read_slang mrc_pkg.sv mrc_ram_1r1w.sv fakeregfile_128x64.sv mrc_ledger_pool.sv mrc_ledger_stream.sv mrc_ledger.sv mrc_ledger_formal.sv --top mrc_ledger_formal -G NUM_STREAMS=1 -G LEDGER_DEPTH=2 -G CHECK_BALANCE=0 -G CHECK_SLOTS=1
balance_prove: read_slang mrc_pkg.sv mrc_ram_1r1w.sv fakeregfile_128x64.sv mrc_ledger_pool.sv mrc_ledger_stream.sv mrc_ledger.sv mrc_ledger_formal.sv --top mrc_ledger_formal -G DRIVE_AGES=0 -G NUM_STREAMS=1
balance: read_slang mrc_pkg.sv mrc_ram_1r1w.sv fakeregfile_128x64.sv mrc_ledger_pool.sv mrc_ledger_stream.sv mrc_ledger.sv mrc_ledger_formal.sv --top mrc_ledger_formal -G DRIVE_AGES=0 -G NUM_STREAMS=2 -G CHECK_ENTRIES=0
balance_deep: read_slang mrc_pkg.sv mrc_ram_1r1w.sv fakeregfile_128x64.sv mrc_ledger_pool.sv mrc_ledger_stream.sv mrc_ledger.sv mrc_ledger_formal.sv --top mrc_ledger_formal -G DRIVE_AGES=0 -G NUM_STREAMS=1 -G CHECK_ENTRIES=0 -G CHECK_INVARIANTS=0
prep -top mrc_ledger_formal
memory_map
setundef -undriven -anyseq
setundef -anyseq
slots: chformal -assert2assume c:g_shadow* c:g_pending_check* c:g_life* c:g_age_invariant* c:g_generation*
slots: chformal -remove c:g_member_invariant* c:g_slot_check*
members: chformal -assert2assume c:g_shadow* c:g_pending_check* c:g_life* c:g_age_invariant* c:g_generation* c:g_slot_invariant* c:g_lag_stage*
members: chformal -remove c:g_slot_check*
owed: chformal -assert2assume c:g_shadow* c:g_pending_check* c:g_life* c:g_age_invariant* c:g_generation* c:g_slot_invariant* c:g_lag_stage* c:g_member_invariant*

[files]
../../rtl/mrc_pkg.sv
../../rtl/mrc_ram_1r1w.sv
fakeregfile_128x64.sv
../../rtl/mrc_ledger_pool.sv
../../rtl/mrc_ledger_stream.sv
../../rtl/mrc_ledger.sv
mrc_ledger_formal.sv
