# =============================================================================
# 7.eqy : APB slave with the write flag reset to 1
# =============================================================================

[gold]
read_slang rtl/cdm_pkg.sv rtl/ctrl/cdm_ctrl_pkg.sv rtl/ctrl/cdm_ctrl_apb.sv --top cdm_ctrl_apb
prep -top cdm_ctrl_apb

[gate]
read_slang rtl/cdm_pkg.sv rtl/ctrl/cdm_ctrl_pkg.sv MUTANT_COPY --top cdm_ctrl_apb
prep -top cdm_ctrl_apb

# The flag is read only after a setup cycle has loaded it, so it is proved
# together with the transfer state rather than matched on its own.
[match *]
gold-nomatch *_nxt
gate-nomatch *_nxt
gold-nomatch write_r
gate-nomatch write_r
gold-nomatch state_r
gate-nomatch state_r
gold-nomatch local_write
gate-nomatch local_write
gold-nomatch byte_mask
gate-nomatch byte_mask
gold-nomatch merged
gate-nomatch merged

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
