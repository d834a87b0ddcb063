# =============================================================================
# 61.eqy : read-range anchor with the decision strobe reset to 1
# =============================================================================

# Both sides start from their own state after reset, the copy with the
# decision strobe set. The reading check is taken out of both sides and its
# move and offset become inputs that both share, so the proof holds for every
# sequence the check can give. Every input of the check (its restart, the
# range start and the valid flag) is compared as an output, which makes the
# check's own outputs equal in the whole unit, and the outputs are compared
# over one partition that holds every register and decision term.
[gold]
read_slang --keep-hierarchy -D SYNTHESIS rtl/cdm_pkg.sv rtl/trk/cdm_trk_read.sv rtl/trk/cdm_trk_anchor.sv --top cdm_trk_anchor
prep -top cdm_trk_anchor
delete cdm_trk_anchor/u_read
hierarchy -top cdm_trk_anchor
expose -input w:read_move w:read_offset
expose w:rule_move
setundef -undriven -zero
setattr -set init 17'd0 w:o_start
setattr -set init 17'd0 w:pre_near_r
setattr -set init 17'd0 w:tail_r
setattr -set init 17'd6 w:lobe_low_r
setattr -set init 17'd0 w:lobe_high_r
setattr -set init 1'd0 w:decide_r
setattr -set init 1'd0 w:lobe_clear_r
setattr -set init 17'd0 w:first_start_r
setattr -set init 17'd0 w:last_start_r
setattr -set init 17'd0 w:own_start_r
setattr -set init 1'd0 w:anchor_valid_r
setattr -set init 1'd0 w:o_valid
setattr -set init 17'd0 w:anchor_r
setattr -set init 8'd0 w:absent_r
setundef -init -zero

[gate]
read_slang --keep-hierarchy -D SYNTHESIS rtl/cdm_pkg.sv rtl/trk/cdm_trk_read.sv MUTANT_COPY --top cdm_trk_anchor
prep -top cdm_trk_anchor
delete cdm_trk_anchor/u_read
hierarchy -top cdm_trk_anchor
expose -input w:read_move w:read_offset
expose w:rule_move
setundef -undriven -zero
setattr -set init 17'd0 w:o_start
setattr -set init 17'd0 w:pre_near_r
setattr -set init 17'd0 w:tail_r
setattr -set init 17'd6 w:lobe_low_r
setattr -set init 17'd0 w:lobe_high_r
setattr -set init 1'd1 w:decide_r
setattr -set init 1'd0 w:lobe_clear_r
setattr -set init 17'd0 w:first_start_r
setattr -set init 17'd0 w:last_start_r
setattr -set init 17'd0 w:own_start_r
setattr -set init 1'd0 w:anchor_valid_r
setattr -set init 1'd0 w:o_valid
setattr -set init 17'd0 w:anchor_r
setattr -set init 8'd0 w:absent_r
setundef -init -zero

# The stray decision after reset or a restart finds the candidate registers
# at their reset values, which leave the anchor unset.
[match cdm_trk_anchor]
gold-nomatch pre_near_r
gate-nomatch pre_near_r
gold-nomatch tail_r
gate-nomatch tail_r
gold-nomatch lobe_low_r
gate-nomatch lobe_low_r
gold-nomatch lobe_high_r
gate-nomatch lobe_high_r
gold-nomatch decide_r
gate-nomatch decide_r
gold-nomatch lobe_clear_r
gate-nomatch lobe_clear_r
gold-nomatch first_start_r
gate-nomatch first_start_r
gold-nomatch last_start_r
gate-nomatch last_start_r
gold-nomatch own_start_r
gate-nomatch own_start_r
gold-nomatch anchor_valid_r
gate-nomatch anchor_valid_r
gold-nomatch anchor_r
gate-nomatch anchor_r
gold-nomatch absent_r
gate-nomatch absent_r
gold-nomatch earlier
gate-nomatch earlier
gold-nomatch absent
gate-nomatch absent
gold-nomatch forget_due
gate-nomatch forget_due
gold-nomatch drift
gate-nomatch drift

[collect cdm_trk_anchor]
group *

[strategy induction]
use sby
depth 4

[strategy pdr]
use sby
engine abc pdr
