# =============================================================================
# 8.eqy : Farrow with the branch-done flag reset to 1
# =============================================================================

[gold]
read_slang rtl/cdm_pkg.sv rtl/fe/cdm_fe_coef_pkg.sv rtl/fe/cdm_fe_pkg.sv rtl/fe/cdm_fe_farrow.sv --top cdm_fe_farrow
prep -top cdm_fe_farrow

[gate]
read_slang rtl/cdm_pkg.sv rtl/fe/cdm_fe_coef_pkg.sv rtl/fe/cdm_fe_pkg.sv MUTANT_COPY --top cdm_fe_farrow
prep -top cdm_fe_farrow

# The stray done flag writes the cleared accumulator over the cleared first
# coefficient, so the flag is proved together with the accumulator.
[match *]
gold-nomatch acc_done_r
gate-nomatch acc_done_r
gold-nomatch acc_power_r
gate-nomatch acc_power_r
gold-nomatch acc_re_r
gate-nomatch acc_re_r
gold-nomatch acc_im_r
gate-nomatch acc_im_r
gold-nomatch round_done_r
gate-nomatch round_done_r
gold-nomatch round_power_r
gate-nomatch round_power_r
gold-nomatch round_re_r
gate-nomatch round_re_r
gold-nomatch round_im_r
gate-nomatch round_im_r

[collect *]
join *

[strategy induction]
use sby
depth 3
engine smtbmc

[strategy pdr]
use sby
engine abc pdr
