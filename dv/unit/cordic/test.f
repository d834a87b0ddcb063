rtl/cdm_pkg.sv
rtl/common/cdm_cordic.sv
dv/unit/cordic/tb.sv
