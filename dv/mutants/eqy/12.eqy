# =============================================================================
# 12.eqy : symbol deinterleaver with the stage D valid reset to 1
# =============================================================================

[gold]
read_slang rtl/cdm_pkg.sv rtl/sdm/cdm_sdm_pkg.sv rtl/common/cdm_fifo.sv rtl/common/cdm_ram_sp.sv rtl/sdm/cdm_sdm_symbol.sv --top cdm_sdm_symbol
prep -top cdm_sdm_symbol

[gate]
read_slang rtl/cdm_pkg.sv rtl/sdm/cdm_sdm_pkg.sv rtl/common/cdm_fifo.sv rtl/common/cdm_ram_sp.sv MUTANT_COPY --top cdm_sdm_symbol
prep -top cdm_sdm_symbol

# Stage D emits only during a readout, and no readout is active in the clock
# after reset or flush, so the valid is proved together with the readout flag.
[match *]
gold-nomatch d_valid_r
gate-nomatch d_valid_r
gold-nomatch d_emit
gate-nomatch d_emit
gold-nomatch d_remainder
gate-nomatch d_remainder
gold-nomatch read_active_r
gate-nomatch read_active_r

[collect *]
join *

[strategy induction]
use sby
depth 3
engine smtbmc

[strategy pdr]
use sby
engine abc pdr
