[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang mrc_pkg.sv mrc_regs_pkg.sv M21_shadow_macro.sv mrc_ram_sp.sv mrc_stream_ctl.sv mrc_regs_global.sv mrc_regs_ctx_dbg.sv mrc_regs_status.sv mrc_regs.sv M21_agree.sv --top mrc_regs
prep -top mrc_regs
setundef -undriven -anyseq

[files]
rtl/mrc_pkg.sv
rtl/mrc_regs_pkg.sv
M21_shadow_macro.sv
rtl/mrc_ram_sp.sv
rtl/mrc_stream_ctl.sv
rtl/mrc_regs_global.sv
rtl/mrc_regs_ctx_dbg.sv
rtl/mrc_regs_status.sv
rtl/mrc_regs.sv
M21_agree.sv
