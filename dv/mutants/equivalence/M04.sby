[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang mrc_pkg.sv mrc_sqrt.sv mrc_inv1p0_rom.sv mrc_log2_rom.sv mrc_div.sv mrc_blk_pkg.sv mrc_blk_scale.sv mrc_blk_stats.sv mrc_blk_ratio.sv mrc_blk_target.sv mrc_blk_writeback.sv mrc_blk.sv M04_agree.sv --top mrc_blk
prep -top mrc_blk
setundef -undriven -anyseq

[files]
rtl/mrc_pkg.sv
rtl/mrc_sqrt.sv
rtl/mrc_inv1p0_rom.sv
rtl/mrc_log2_rom.sv
rtl/mrc_div.sv
rtl/mrc_blk_pkg.sv
rtl/mrc_blk_scale.sv
rtl/mrc_blk_stats.sv
rtl/mrc_blk_ratio.sv
rtl/mrc_blk_target.sv
rtl/mrc_blk_writeback.sv
rtl/mrc_blk.sv
M04_agree.sv
