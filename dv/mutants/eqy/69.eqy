# =============================================================================
# 69.eqy : class sum cleared by a zero of another width
# =============================================================================

[gold]
read_slang --keep-hierarchy -D SYNTHESIS rtl/cdm_pkg.sv rtl/common/cdm_recip_pkg.sv rtl/eqm/cdm_eqm_pkg.sv rtl/eqm/cdm_eqm_bias_pkg.sv rtl/eqm/cdm_eqm_class.sv --top cdm_eqm_class
prep -top cdm_eqm_class
memory_map

[gate]
read_slang --keep-hierarchy -D SYNTHESIS rtl/cdm_pkg.sv rtl/common/cdm_recip_pkg.sv rtl/eqm/cdm_eqm_pkg.sv rtl/eqm/cdm_eqm_bias_pkg.sv MUTANT_COPY --top cdm_eqm_class
prep -top cdm_eqm_class
memory_map

# The zero of the first cell is widened to the sum it is added to, so its
# own width does not matter.
[collect cdm_eqm_class]
join *

# Structural hashing settles the many unchanged adders at once, which the
# built-in solver takes minutes over
[strategy pdr]
use sby
engine abc pdr
