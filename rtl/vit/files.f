rtl/vit/cdm_vit_pkg.sv
rtl/vit/cdm_vit_acs.sv
rtl/vit/cdm_vit_traceback.sv
rtl/vit/cdm_vit_reencode.sv
rtl/vit/cdm_vit.sv
