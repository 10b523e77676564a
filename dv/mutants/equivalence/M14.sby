# The checker sits in the ledger harness. The entry and slot invariants that
# the mrc_ledger tasks entries and slots prove by induction are assumed here,
# and the member and slot-total invariants are proved with the agreement.

[options]
mode prove
depth 2
timeout 1800

[engines]
smtbmc yices

[script]
read_slang mrc_pkg.sv mrc_ram_1r1w.sv fakeregfile_128x64.sv mrc_ledger_pool.sv mrc_ledger_stream.sv mrc_ledger.sv mrc_ledger_formal.sv M14_agree.sv --top mrc_ledger_formal -G NUM_STREAMS=1 -G LEDGER_DEPTH=2 -G CHECK_BALANCE=0 -G CHECK_SLOTS=1
prep -top mrc_ledger_formal
memory_map
setundef -undriven -anyseq
setundef -anyseq
chformal -assert2assume c:g_shadow* c:g_pending_check* c:g_life* c:g_age_invariant* c:g_generation* c:g_slot_invariant* c:g_lag_stage*

[files]
rtl/mrc_pkg.sv
rtl/mrc_ram_1r1w.sv
formal/fakeregfile_128x64.sv
rtl/mrc_ledger_pool.sv
rtl/mrc_ledger_stream.sv
rtl/mrc_ledger.sv
../../../../dv/formal/mrc_ledger_formal.sv
M14_agree.sv
