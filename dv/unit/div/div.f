rtl/mrc_pkg.sv
rtl/mrc_div.sv
dv/unit/div/mrc_div_tb.sv
