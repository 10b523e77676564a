rtl/mrc_md_pkg.sv
+incdir+dv/tb/md
+incdir+dv/tests/cases
dv/tb/md/mrc_md_tb.sv
