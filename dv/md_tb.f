-f rtl/mrc_md.f
-f dv/md_checkers.f
+incdir+dv/tb/md
+incdir+dv/tests/cases
dv/tb/md/mrc_md_tb.sv
