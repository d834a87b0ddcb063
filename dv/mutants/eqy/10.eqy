# =============================================================================
# 10.eqy : Farrow with the first-product flag reset to 1
# =============================================================================

[gold]
read_slang rtl/cdm_pkg.sv rtl/fe/cdm_fe_coef_pkg.sv rtl/fe/cdm_fe_pkg.sv rtl/fe/cdm_fe_farrow.sv --top cdm_fe_farrow
prep -top cdm_fe_farrow

[gate]
read_slang rtl/cdm_pkg.sv rtl/fe/cdm_fe_coef_pkg.sv rtl/fe/cdm_fe_pkg.sv MUTANT_COPY --top cdm_fe_farrow
prep -top cdm_fe_farrow

# The first flag is loaded with every valid product, so it is proved together
# with the valid pipeline.
[match *]
gold-nomatch pre_valid_r
gate-nomatch pre_valid_r
gold-nomatch pre_first_r
gate-nomatch pre_first_r
gold-nomatch part_valid_r
gate-nomatch part_valid_r
gold-nomatch part_first_r
gate-nomatch part_first_r
gold-nomatch product_valid_r
gate-nomatch product_valid_r
gold-nomatch product_first_r
gate-nomatch product_first_r

[collect *]
join *

[strategy induction]
use sby
depth 3
engine smtbmc

[strategy pdr]
use sby
engine abc pdr
