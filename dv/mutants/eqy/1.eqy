# =============================================================================
# 1.eqy : channel filter with the product valid flag reset to 1
# =============================================================================

[gold]
read_slang rtl/cdm_pkg.sv rtl/fe/cdm_fe_coef_pkg.sv rtl/fe/cdm_fe_pkg.sv rtl/common/cdm_ram_1r1w.sv rtl/fe/cdm_fe_chanfilt.sv --top cdm_fe_chanfilt
prep -top cdm_fe_chanfilt

[gate]
read_slang rtl/cdm_pkg.sv rtl/fe/cdm_fe_coef_pkg.sv rtl/fe/cdm_fe_pkg.sv rtl/common/cdm_ram_1r1w.sv MUTANT_COPY --top cdm_fe_chanfilt
prep -top cdm_fe_chanfilt

# The stray valid adds the cleared product to the accumulator, so the flag is
# proved together with the product registers and the last flag.
[match *]
gold-nomatch product_valid_r
gate-nomatch product_valid_r
gold-nomatch product_last_r
gate-nomatch product_last_r
gold-nomatch product_re_r
gate-nomatch product_re_r
gold-nomatch product_im_r
gate-nomatch product_im_r

[collect *]
join *

[strategy induction]
use sby
depth 3
engine smtbmc

[strategy pdr]
use sby
engine abc pdr
