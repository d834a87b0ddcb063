# =============================================================================
# 21.eqy : integer search with the product strobe reset to 1
# =============================================================================

[gold]
read_slang --keep-hierarchy --no-implicit-memories -D SYNTHESIS rtl/cdm_pkg.sv rtl/common/cdm_ram_1r1w.sv rtl/common/cdm_cordic.sv rtl/acq/cdm_acq_pkg.sv rtl/acq/cdm_acq_int.sv --top cdm_acq_int
blackbox cdm_ram_1r1w* cdm_cordic*
prep -top cdm_acq_int

[gate]
read_slang --keep-hierarchy --no-implicit-memories -D SYNTHESIS rtl/cdm_pkg.sv rtl/common/cdm_ram_1r1w.sv rtl/common/cdm_cordic.sv rtl/acq/cdm_acq_pkg.sv MUTANT_COPY --top cdm_acq_int
blackbox cdm_ram_1r1w* cdm_cordic*
prep -top cdm_acq_int

# The strobe is compared through the accumulators and the dump. The search
# state and the used flags are compared in the same partition, because a
# reset clears them in the clock before the strobe can differ.
[match cdm_acq_int]
gold-nomatch prod_go_r
gate-nomatch prod_go_r

[collect cdm_acq_int]
join *
bind state_r
bind acc_used_r
bind prod_acc_used

# The word-level solver keeps the 28-bit accumulators tractable
[strategy induction]
use sby
engine smtbmc bitwuzla
depth 2
