# =============================================================================
# 121.eqy : tap scan with the peak kept on an equal power
# =============================================================================

[gold]
read_slang -D SYNTHESIS rtl/cdm_pkg.sv rtl/trk/cdm_trk_scan.sv --top cdm_trk_scan
prep -top cdm_trk_scan
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS rtl/cdm_pkg.sv MUTANT_COPY --top cdm_trk_scan
prep -top cdm_trk_scan
memory_map
opt_clean

# A tap power equal to the running peak gives the same peak on either branch.
[collect cdm_trk_scan]
join *

[strategy sat]
use sat
depth 2
timeout 60
