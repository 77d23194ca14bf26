dv/bfm/vtr_dv_pkg.sv
+incdir+dv/tests/cases
dv/bfm/vtr_cases_tb.sv
