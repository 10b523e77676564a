# The checker sits in the ledger harness at two ports, four streams and two
# entries per port. Every invariant of the mrc_ledger tasks from
# entries_small to balance is assumed here, among them a_slot_owes_blocks
# and a_slot_owes_alloc (a slot with no outstanding block owes no
# allocation) and a_owed_reopen, and only the agreement is proved.

[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang mrc_pkg.sv mrc_ram_1r1w.sv fakeregfile_128x64.sv mrc_ledger_pool.sv mrc_ledger_stream.sv mrc_ledger.sv mrc_ledger_formal.sv M14_agree.sv --top mrc_ledger_formal -G NUM_STREAMS=4 -G LEDGER_DEPTH=2 -G CHECK_SLOTS=1 -G CHECK_OWED=1
prep -top mrc_ledger_formal
memory_map
setundef -undriven -anyseq
setundef -anyseq
chformal -assert2assume c:g_shadow* c:g_pending_check* c:g_life* c:g_age_invariant* c:g_generation* c:g_slot_invariant* c:g_lag_stage* c:g_member_invariant* c:g_slot_check* c:g_slot_alloc* c:g_owed_invariant* c:g_owed_total* c:g_owed_check*

[files]
rtl/mrc_pkg.sv
rtl/mrc_ram_1r1w.sv
formal/fakeregfile_128x64.sv
rtl/mrc_ledger_pool.sv
rtl/mrc_ledger_stream.sv
rtl/mrc_ledger.sv
../../../../dv/formal/mrc_ledger_formal.sv
M14_agree.sv
