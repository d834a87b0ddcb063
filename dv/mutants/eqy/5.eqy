# =============================================================================
# 5.eqy : ACS array with one clear past the last state
# =============================================================================

# The clear past the last state becomes a metric write port that is never
# enabled. Both sides drop such ports and map the metrics to flops, because a
# metric memory would be matched whole and its writes left unchecked.
[gold]
read_slang rtl/cdm_pkg.sv rtl/vit/cdm_vit_pkg.sv rtl/vit/cdm_vit_acs.sv --top cdm_vit_acs
prep -top cdm_vit_acs
opt_mem
memory_map
opt_clean

[gate]
read_slang rtl/cdm_pkg.sv rtl/vit/cdm_vit_pkg.sv MUTANT_COPY --top cdm_vit_acs
prep -top cdm_vit_acs
opt_mem
memory_map
opt_clean

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr

[strategy induction]
use sby
depth 3
engine smtbmc
