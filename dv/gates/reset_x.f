rtl/mrc_pkg.sv
-f dv/macros.f
dv/gates/mrc_reset_x_tb.sv
