# =============================================================================
# 13.eqy : window capture with the last-beat flag reset to 1
# =============================================================================

[gold]
read_slang --keep-hierarchy -D SYNTHESIS rtl/cdm_pkg.sv rtl/common/cdm_ram_sp.sv rtl/fft/cdm_fft_pkg.sv rtl/fft/cdm_fft_twiddle_rom.sv rtl/fft/cdm_fft_twiddle.sv rtl/fft/cdm_fft_butterfly.sv rtl/fft/cdm_fft_engine.sv rtl/fft/cdm_fft_readout.sv rtl/fft/cdm_fft_ir.sv rtl/fft/cdm_fft.sv --top cdm_fft
blackbox cdm_ram_sp* cdm_fft_engine* cdm_fft_readout* cdm_fft_ir*
prep -top cdm_fft

[gate]
read_slang --keep-hierarchy -D SYNTHESIS rtl/cdm_pkg.sv rtl/common/cdm_ram_sp.sv rtl/fft/cdm_fft_pkg.sv rtl/fft/cdm_fft_twiddle_rom.sv rtl/fft/cdm_fft_twiddle.sv rtl/fft/cdm_fft_butterfly.sv rtl/fft/cdm_fft_engine.sv rtl/fft/cdm_fft_readout.sv rtl/fft/cdm_fft_ir.sv MUTANT_COPY --top cdm_fft
blackbox cdm_ram_sp* cdm_fft_engine* cdm_fft_readout* cdm_fft_ir*
prep -top cdm_fft

# The submodules are the same in both, so only the capture and hand-over
# logic is compared. The write flags are compared through the window end.
[match cdm_fft]
gold-nomatch write_valid_r
gate-nomatch write_valid_r
gold-nomatch write_last_r
gate-nomatch write_last_r

# One partition per net keeps the run short
[collect cdm_fft]
join *

[strategy induction]
use sby
depth 4

[strategy pdr]
use sby
engine abc pdr
