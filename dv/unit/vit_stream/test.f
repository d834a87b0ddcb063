rtl/cdm_pkg.sv
rtl/common/cdm_ram_1r1w.sv
rtl/vit/cdm_vit_pkg.sv
rtl/vit/cdm_vit_acs.sv
rtl/vit/cdm_vit_traceback.sv
rtl/vit/cdm_vit_reencode.sv
rtl/vit/cdm_vit.sv
dv/unit/vit_stream/tb.sv
