# =============================================================================
# 73.eqy : class operand shift compared with zero inclusively
# =============================================================================

[gold]
read_slang --keep-hierarchy -D SYNTHESIS rtl/cdm_pkg.sv rtl/common/cdm_recip_pkg.sv rtl/eqm/cdm_eqm_pkg.sv rtl/eqm/cdm_eqm_bias_pkg.sv rtl/eqm/cdm_eqm_class.sv --top cdm_eqm_class
prep -top cdm_eqm_class
memory_map

[gate]
read_slang --keep-hierarchy -D SYNTHESIS rtl/cdm_pkg.sv rtl/common/cdm_recip_pkg.sv rtl/eqm/cdm_eqm_pkg.sv rtl/eqm/cdm_eqm_bias_pkg.sv MUTANT_COPY --top cdm_eqm_class
prep -top cdm_eqm_class
memory_map

# A difference of zero gives a shift of zero on either branch.
[collect cdm_eqm_class]
join *

# Structural hashing settles the many unchanged adders at once, which the
# built-in solver takes minutes over
[strategy pdr]
use sby
engine abc pdr
