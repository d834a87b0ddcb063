# =============================================================================
# 95.eqy : TPS frame sync with one more pass of the sync word loop
# =============================================================================

[gold]
read_slang --keep-hierarchy -D SYNTHESIS rtl/cdm_pkg.sv rtl/tps/cdm_tps_pkg.sv rtl/tps/cdm_tps_frame.sv --top cdm_tps_frame
prep -top cdm_tps_frame

[gate]
read_slang --keep-hierarchy -D SYNTHESIS rtl/cdm_pkg.sv rtl/tps/cdm_tps_pkg.sv MUTANT_COPY --top cdm_tps_frame
prep -top cdm_tps_frame

# The extra pass writes below bit 0 of the word, which selects no bit.
[collect cdm_tps_frame]
join *

[strategy induction]
use sby
depth 2

[strategy pdr]
use sby
engine abc pdr
