rtl/cdm_pkg.sv
rtl/common/cdm_ram_1r1w.sv
rtl/common/cdm_cordic.sv
rtl/acq/cdm_acq_pkg.sv
rtl/acq/cdm_acq_log2.sv
rtl/acq/cdm_acq_corr.sv
rtl/acq/cdm_acq_hyp.sv
rtl/acq/cdm_acq_read.sv
rtl/acq/cdm_acq_int.sv
rtl/acq/cdm_acq.sv
dv/unit/acq_timing/tb.sv
