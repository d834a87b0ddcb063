# =============================================================================
# 61.eqy : read-range anchor with the decision strobe reset to 1
# =============================================================================

[gold]
read_slang --keep-hierarchy -D SYNTHESIS rtl/cdm_pkg.sv rtl/trk/cdm_trk_anchor.sv --top cdm_trk_anchor
prep -top cdm_trk_anchor

[gate]
read_slang --keep-hierarchy -D SYNTHESIS rtl/cdm_pkg.sv MUTANT_COPY --top cdm_trk_anchor
prep -top cdm_trk_anchor

# The stray decision after reset or a restart finds the candidate registers
# at their reset values, which leave the anchor unset, so the strobe is
# compared together with the registers that it writes.
[match cdm_trk_anchor]
gold-nomatch decide_r
gate-nomatch decide_r
gold-nomatch anchor_valid_r
gate-nomatch anchor_valid_r
gold-nomatch anchor_r
gate-nomatch anchor_r
gold-nomatch absent_r
gate-nomatch absent_r

[collect cdm_trk_anchor]
join *

[strategy induction]
use sby
depth 4

[strategy pdr]
use sby
engine abc pdr
