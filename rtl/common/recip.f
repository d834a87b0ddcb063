rtl/common/cdm_recip.sv
