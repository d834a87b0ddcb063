+define+CDM_NETLIST
+incdir+dv/top
rtl/cdm_pkg.sv
-f dv/tb/cdm_tb.f
dv/top/cdm_top_tests.sv
dv/top/cdm_top_tb.sv
