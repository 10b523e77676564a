dv/checkers/mrc_checker_arm.sv
dv/checkers/mrc_fifo_checker.sv
dv/checkers/mrc_ram_checker.sv
dv/checkers/mrc_div_count_checker.sv
