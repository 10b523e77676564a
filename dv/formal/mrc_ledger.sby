[tasks]
entries
entries_small
slots
members
owed
owed_alloc
balance_state
balance

[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc bitwuzla

[script]
entries: read_slang mrc_pkg.sv mrc_ram_1r1w.sv fakeregfile_128x64.sv mrc_ledger_pool.sv mrc_ledger_stream.sv mrc_ledger.sv mrc_ledger_formal.sv --top mrc_ledger_formal
entries_small: read_slang mrc_pkg.sv mrc_ram_1r1w.sv fakeregfile_128x64.sv mrc_ledger_pool.sv mrc_ledger_stream.sv mrc_ledger.sv mrc_ledger_formal.sv --top mrc_ledger_formal -G LEDGER_DEPTH=2
slots: read_slang mrc_pkg.sv mrc_ram_1r1w.sv fakeregfile_128x64.sv mrc_ledger_pool.sv mrc_ledger_stream.sv mrc_ledger.sv mrc_ledger_formal.sv --top mrc_ledger_formal -G LEDGER_DEPTH=2 -G CHECK_SLOTS=1
members: read_slang mrc_pkg.sv mrc_ram_1r1w.sv fakeregfile_128x64.sv mrc_ledger_pool.sv mrc_ledger_stream.sv mrc_ledger.sv mrc_ledger_formal.sv --top mrc_ledger_formal -G LEDGER_DEPTH=2 -G CHECK_SLOTS=1
owed: read_slang mrc_pkg.sv mrc_ram_1r1w.sv fakeregfile_128x64.sv mrc_ledger_pool.sv mrc_ledger_stream.sv mrc_ledger.sv mrc_ledger_formal.sv --top mrc_ledger_formal -G LEDGER_DEPTH=2 -G CHECK_SLOTS=1
owed_alloc: read_slang mrc_pkg.sv mrc_ram_1r1w.sv fakeregfile_128x64.sv mrc_ledger_pool.sv mrc_ledger_stream.sv mrc_ledger.sv mrc_ledger_formal.sv --top mrc_ledger_formal -G LEDGER_DEPTH=2 -G CHECK_SLOTS=1 -G ONE_ALLOC=1
balance_state: read_slang mrc_pkg.sv mrc_ram_1r1w.sv fakeregfile_128x64.sv mrc_ledger_pool.sv mrc_ledger_stream.sv mrc_ledger.sv mrc_ledger_formal.sv --top mrc_ledger_formal -G LEDGER_DEPTH=2 -G CHECK_SLOTS=1 -G CHECK_OWED=1
balance: read_slang mrc_pkg.sv mrc_ram_1r1w.sv fakeregfile_128x64.sv mrc_ledger_pool.sv mrc_ledger_stream.sv mrc_ledger.sv mrc_ledger_formal.sv --top mrc_ledger_formal -G LEDGER_DEPTH=2 -G CHECK_SLOTS=1 -G CHECK_OWED=1 -G ONE_ALLOC=1
prep -top mrc_ledger_formal
memory_map
setundef -undriven -anyseq
setundef -anyseq
slots: chformal -assert2assume c:g_shadow* c:g_pending_check* c:g_life* c:g_age_invariant* c:g_generation*
slots: chformal -remove c:g_member_invariant* c:g_slot_check* c:g_slot_alloc*
members: chformal -assert2assume c:g_shadow* c:g_pending_check* c:g_life* c:g_age_invariant* c:g_generation* c:g_slot_invariant* c:g_lag_stage*
members: chformal -remove c:g_slot_check* c:g_slot_alloc*
owed: chformal -assert2assume c:g_shadow* c:g_pending_check* c:g_life* c:g_age_invariant* c:g_generation* c:g_slot_invariant* c:g_lag_stage* c:g_member_invariant*
owed: chformal -remove c:g_slot_alloc*
owed_alloc: chformal -assert2assume c:g_shadow* c:g_pending_check* c:g_life* c:g_age_invariant* c:g_generation* c:g_slot_invariant* c:g_lag_stage* c:g_member_invariant* c:g_slot_check*
balance_state: chformal -assert2assume c:g_shadow* c:g_pending_check* c:g_life* c:g_age_invariant* c:g_generation* c:g_slot_invariant* c:g_lag_stage* c:g_member_invariant* c:g_slot_check* c:g_slot_alloc*
balance_state: chformal -remove c:g_owed_total* c:g_owed_check*
balance: chformal -assert2assume c:g_shadow* c:g_pending_check* c:g_life* c:g_age_invariant* c:g_generation* c:g_slot_invariant* c:g_lag_stage* c:g_member_invariant* c:g_slot_check* c:g_slot_alloc* c:g_alloc_token* c:g_owed_invariant*

[files]
../../rtl/mrc_pkg.sv
../../rtl/mrc_ram_1r1w.sv
fakeregfile_128x64.sv
../../rtl/mrc_ledger_pool.sv
../../rtl/mrc_ledger_stream.sv
../../rtl/mrc_ledger.sv
mrc_ledger_formal.sv
