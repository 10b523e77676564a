rtl/mrc_pkg.sv
-f dv/macros.f
+incdir+dv/tb
+incdir+dv/tests/cases
dv/tb/mrc_top_checker.sv
dv/tb/tb.sv
