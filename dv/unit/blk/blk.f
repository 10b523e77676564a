rtl/mrc_pkg.sv
rtl/mrc_log2_rom.sv
rtl/mrc_exp2_rom.sv
rtl/mrc_inv1p0_rom.sv
rtl/mrc_sqrt.sv
rtl/mrc_div.sv
rtl/mrc_blk_pkg.sv
rtl/mrc_blk_scale.sv
rtl/mrc_blk_stats.sv
rtl/mrc_blk_ratio.sv
rtl/mrc_blk_target.sv
rtl/mrc_blk_writeback.sv
rtl/mrc_blk.sv
dv/checkers/mrc_checker_arm.sv
dv/checkers/mrc_blk_checker.sv
dv/unit/blk/mrc_blk_golden_pkg.sv
dv/unit/blk/mrc_blk_tb.sv
