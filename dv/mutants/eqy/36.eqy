# =============================================================================
# 36.eqy : impulse-response capture with the last-beat flag reset to 1
# =============================================================================

[gold]
read_slang --keep-hierarchy -D SYNTHESIS rtl/cdm_pkg.sv rtl/common/cdm_ram_sp.sv rtl/fft/cdm_fft_pkg.sv rtl/fft/cdm_fft_ir.sv --top cdm_fft_ir
blackbox cdm_ram_sp*
prep -top cdm_fft_ir

[gate]
read_slang --keep-hierarchy -D SYNTHESIS rtl/cdm_pkg.sv rtl/common/cdm_ram_sp.sv rtl/fft/cdm_fft_pkg.sv MUTANT_COPY --top cdm_fft_ir
blackbox cdm_ram_sp*
prep -top cdm_fft_ir

# The last flag is read only with the write valid, which reset and flush
# clear, so the two are compared through the end of the request.
[match cdm_fft_ir]
gold-nomatch write_valid_r
gate-nomatch write_valid_r
gold-nomatch write_last_r
gate-nomatch write_last_r

[collect cdm_fft_ir]
join *

[strategy induction]
use sby
depth 4

[strategy pdr]
use sby
engine abc pdr
