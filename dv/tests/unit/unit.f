rtl/mrc_reset_sync.sv
rtl/mrc_fifo.sv
rtl/mrc_ram_sp.sv
rtl/mrc_ram_1r1w.sv
rtl/mrc_div_count.sv
-f dv/macros.f
-f dv/checkers.f
dv/tests/unit/mrc_fifo_harness.sv
dv/tests/unit/mrc_ram_harness.sv
dv/tests/unit/mrc_leaf_tb.sv
