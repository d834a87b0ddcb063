# =============================================================================
# 123.eqy : tap scan with one wait stage past the last
# =============================================================================

# Both sides keep the arrays as registers. Inferred as memories, the write
# past the end keeps a two-bit address that wraps it onto stage 0, although
# the language drops a write to an index outside the array (IEEE 1800-2017,
# section 7.4.6).
[gold]
read_slang --no-implicit-memories -D SYNTHESIS rtl/cdm_pkg.sv rtl/trk/cdm_trk_scan.sv --top cdm_trk_scan
prep -top cdm_trk_scan
opt_clean

[gate]
read_slang --no-implicit-memories -D SYNTHESIS rtl/cdm_pkg.sv MUTANT_COPY --top cdm_trk_scan
prep -top cdm_trk_scan
opt_clean

# The extra pass writes the wait stage past the end of the pipeline, which
# the language drops.
[collect cdm_trk_scan]
join *

[strategy sat]
use sat
depth 2
timeout 60

# The edge registers of the eight level steps form two wide partitions, which
# the built-in solver does not finish in time and structural hashing settles
[strategy pdr]
use sby
engine abc pdr
timeout 600
