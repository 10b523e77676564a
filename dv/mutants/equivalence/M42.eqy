[gold]
read_slang formal/fakeregfile_128x64.sv rtl/mrc_pkg.sv rtl/mrc_ram_1r1w.sv rtl/mrc_sqrt.sv rtl/mrc_inv1p0_rom.sv rtl/mrc_div.sv rtl/mrc_div_iter.sv rtl/mrc_log2_rom.sv rtl/mrc_exp2_rom.sv rtl/mrc_fit_ratio.sv rtl/mrc_fit_predict.sv rtl/mrc_fit_zpass.sv rtl/mrc_fit_sigma_pass.sv rtl/mrc_fit_buffer.sv rtl/mrc_fit_log.sv rtl/mrc_fit_engine.sv M42_outputs.sv --top mrc_fit_engine_m42_outputs
prep -top mrc_fit_engine_m42_outputs
memory_map -rom-only
opt_clean

[gate]
read_slang formal/fakeregfile_128x64.sv gate/rtl/mrc_pkg.sv gate/rtl/mrc_ram_1r1w.sv gate/rtl/mrc_sqrt.sv gate/rtl/mrc_inv1p0_rom.sv gate/rtl/mrc_div.sv gate/rtl/mrc_div_iter.sv gate/rtl/mrc_log2_rom.sv gate/rtl/mrc_exp2_rom.sv gate/rtl/mrc_fit_ratio.sv gate/rtl/mrc_fit_predict.sv gate/rtl/mrc_fit_zpass.sv gate/rtl/mrc_fit_sigma_pass.sv gate/rtl/mrc_fit_buffer.sv gate/rtl/mrc_fit_log.sv gate/rtl/mrc_fit_engine.sv M42_outputs.sv --top mrc_fit_engine_m42_outputs
prep -top mrc_fit_engine_m42_outputs
memory_map -rom-only
opt_clean

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
