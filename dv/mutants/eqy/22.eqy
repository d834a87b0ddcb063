# =============================================================================
# 22.eqy : twiddle fold with the octant swap at the boundary
# =============================================================================

[gold]
read_slang -D SYNTHESIS rtl/cdm_pkg.sv rtl/fft/cdm_fft_pkg.sv rtl/fft/cdm_fft_twiddle_rom.sv rtl/fft/cdm_fft_twiddle.sv --top cdm_fft_twiddle
prep -top cdm_fft_twiddle
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS rtl/cdm_pkg.sv rtl/fft/cdm_fft_pkg.sv rtl/fft/cdm_fft_twiddle_rom.sv MUTANT_COPY --top cdm_fft_twiddle
prep -top cdm_fft_twiddle
memory_map
opt_clean

# The fold register and the table index are compared only through the twiddle
[match cdm_fft_twiddle]
gold-nomatch swap_r
gate-nomatch swap_r
gold-nomatch index_r
gate-nomatch index_r
gold-nomatch octant_value
gate-nomatch octant_value
gold-nomatch table_value
gate-nomatch table_value
gold-nomatch u_rom.*
gate-nomatch u_rom.*

# One partition per net keeps the run short
[collect cdm_fft_twiddle]
join *

[strategy induction]
use sby
depth 4

[strategy pdr]
use sby
engine abc pdr
