rtl/mrc_pkg.sv
rtl/mrc_ram_1r1w.sv
rtl/mrc_sqrt.sv
rtl/mrc_div.sv
rtl/mrc_div_iter.sv
rtl/mrc_div_count.sv
rtl/mrc_log2_rom.sv
rtl/mrc_exp2_rom.sv
rtl/mrc_fit_ratio.sv
rtl/mrc_fit_predict.sv
rtl/mrc_fit_terms.sv
rtl/mrc_fit_zpass.sv
rtl/mrc_fit_sigma_pass.sv
rtl/mrc_fit_buffer.sv
rtl/mrc_fit_log.sv
rtl/mrc_fit_engine.sv
dv/macros/fakeregfile_128x64.sv
dv/checkers/mrc_checker_arm.sv
dv/checkers/mrc_div_count_checker.sv
dv/unit/fit/mrc_fit_golden_pkg.sv
dv/unit/fit/mrc_fit_real_pkg.sv
dv/unit/fit/mrc_fit_tb.sv
