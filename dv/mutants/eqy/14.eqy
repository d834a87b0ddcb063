# =============================================================================
# 14.eqy : FFT read-out with the first-pilot flag reset to 1
# =============================================================================

[gold]
read_slang -D SYNTHESIS rtl/cdm_pkg.sv rtl/fft/cdm_fft_pkg.sv rtl/fft/cdm_fft_readout.sv --top cdm_fft_readout
prep -top cdm_fft_readout

[gate]
read_slang -D SYNTHESIS rtl/cdm_pkg.sv rtl/fft/cdm_fft_pkg.sv MUTANT_COPY --top cdm_fft_readout
prep -top cdm_fft_readout

# The flag is compared through the beats, in one partition with the pass
# state and phase that decide when it is read
[match cdm_fft_readout]
gold-nomatch first_pilot_*
gate-nomatch first_pilot_*

[collect cdm_fft_readout]
join *
bind state_r
bind phase_r

[strategy induction]
use sby
depth 6

[strategy pdr]
use sby
engine abc pdr
