rtl/cdm_pkg.sv
rtl/trk/cdm_trk_pkg.sv
rtl/trk/cdm_trk_loop.sv
rtl/trk/cdm_trk_reacquire.sv
dv/unit/trk_loops_reacquire/tb.sv
