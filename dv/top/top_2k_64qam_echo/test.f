rtl/cdm_pkg.sv
-f rtl/cdm_demod.f
-f dv/tb/cdm_tb.f
dv/top/top_2k_64qam_echo/tb.sv
