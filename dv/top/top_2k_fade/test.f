rtl/cdm_pkg.sv
-f rtl/cdm_demod.f
-f dv/tb/cdm_tb.f
dv/top/top_2k_fade/tb.sv
