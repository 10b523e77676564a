rtl/mrc_md_pkg.sv
dv/gates/mrc_md_reset_x_tb.sv
