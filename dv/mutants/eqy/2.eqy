# =============================================================================
# 2.eqy : half-band with the idle last-tap flag set to 1
# =============================================================================

[gold]
read_slang rtl/cdm_pkg.sv rtl/fe/cdm_fe_coef_pkg.sv rtl/fe/cdm_fe_pkg.sv rtl/fe/cdm_fe_halfband.sv --top cdm_fe_halfband
prep -top cdm_fe_halfband

[gate]
read_slang rtl/cdm_pkg.sv rtl/fe/cdm_fe_coef_pkg.sv rtl/fe/cdm_fe_pkg.sv MUTANT_COPY --top cdm_fe_halfband
prep -top cdm_fe_halfband

# The last flag counts only beside a valid product, so the flag pipeline is
# proved as one sequential group.
[match *]
gold-nomatch pre_valid_r
gate-nomatch pre_valid_r
gold-nomatch pre_last_r
gate-nomatch pre_last_r
gold-nomatch product_valid_r
gate-nomatch product_valid_r
gold-nomatch product_last_r
gate-nomatch product_last_r

[collect *]
join *

[strategy induction]
use sby
depth 3
engine smtbmc

[strategy pdr]
use sby
engine abc pdr
