dv/checkers/mrc_checker_arm.sv
dv/checkers/mrc_fifo_checker.sv
dv/checkers/mrc_md_lane_checker.sv
dv/checkers/mrc_md_port_checker.sv
dv/checkers/mrc_md_cost_checker.sv
dv/checkers/mrc_md_regs_checker.sv
dv/checkers/mrc_md_top_checker.sv
