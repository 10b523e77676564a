rtl/mrc_sqrt.sv
dv/unit/sqrt/mrc_sqrt_tb.sv
