-f rtl/mrc.f
-f dv/macros.f
dv/checkers/mrc_checker_arm.sv
dv/checkers/mrc_fifo_checker.sv
dv/checkers/mrc_ram_checker.sv
dv/checkers/mrc_div_count_checker.sv
dv/checkers/mrc_arb_checker.sv
dv/checkers/mrc_blk_checker.sv
dv/checkers/mrc_ctx_checker.sv
dv/checkers/mrc_fit_checker.sv
dv/checkers/mrc_ledger_checker.sv
dv/checkers/mrc_regs_checker.sv
dv/checkers/mrc_alloc_checker.sv
+incdir+dv/tb
+incdir+dv/tests/cases
dv/tb/mrc_top_checker.sv
dv/tb/tb.sv
