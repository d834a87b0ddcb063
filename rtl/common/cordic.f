rtl/common/cdm_cordic.sv
