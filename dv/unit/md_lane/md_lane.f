rtl/mrc_md_pkg.sv
rtl/mrc_md_fwd.sv
rtl/mrc_md_quant.sv
rtl/mrc_md_rate.sv
rtl/mrc_md_inv.sv
rtl/mrc_md_lane.sv
dv/checkers/mrc_checker_arm.sv
dv/checkers/mrc_md_lane_checker.sv
dv/unit/md_lane/mrc_md_lane_tb.sv
