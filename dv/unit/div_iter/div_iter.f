rtl/mrc_div_iter.sv
dv/unit/div_iter/mrc_div_iter_tb.sv
