[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang fakeregfile_128x64.sv mrc_pkg.sv mrc_ram_1r1w.sv mrc_sqrt.sv mrc_inv1p0_rom.sv mrc_div.sv mrc_div_iter.sv mrc_div_count.sv mrc_log2_rom.sv mrc_exp2_rom.sv mrc_fit_ratio.sv mrc_fit_predict.sv mrc_fit_terms.sv mrc_fit_zpass.sv mrc_fit_sigma_pass.sv mrc_fit_buffer.sv mrc_fit_log.sv mrc_fit_engine.sv mrc_fit_average.sv mrc_fit_queue.sv mrc_fifo.sv mrc_fit.sv M35_agree.sv --top mrc_fit
prep -top mrc_fit
memory_map -rom-only
opt_clean
setundef -undriven -anyseq

[files]
formal/fakeregfile_128x64.sv
rtl/mrc_pkg.sv
rtl/mrc_ram_1r1w.sv
rtl/mrc_sqrt.sv
rtl/mrc_inv1p0_rom.sv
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
rtl/mrc_fit_average.sv
rtl/mrc_fit_queue.sv
rtl/mrc_fifo.sv
rtl/mrc_fit.sv
M35_agree.sv
