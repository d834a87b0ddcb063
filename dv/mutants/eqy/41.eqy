# =============================================================================
# 41.eqy : MER noise search with one loop pass past the error sum
# =============================================================================

[gold]
read_slang --keep-hierarchy -D SYNTHESIS rtl/cdm_pkg.sv rtl/common/cdm_ram_sp.sv rtl/common/cdm_ram_1r1w.sv rtl/common/cdm_recip_pkg.sv rtl/common/cdm_recip.sv rtl/eqm/cdm_eqm_pkg.sv rtl/eqm/cdm_eqm_log_pkg.sv rtl/eqm/cdm_eqm_bias_pkg.sv rtl/eqm/cdm_eqm_log.sv rtl/eqm/cdm_eqm_db.sv rtl/eqm/cdm_eqm_bias.sv rtl/eqm/cdm_eqm_class.sv rtl/eqm/cdm_eqm_mer.sv --top cdm_eqm_mer
blackbox cdm_recip* cdm_ram_sp* cdm_ram_1r1w* cdm_eqm_log* cdm_eqm_db* cdm_eqm_bias* cdm_eqm_class*
prep -top cdm_eqm_mer
memory_map

[gate]
read_slang --keep-hierarchy -D SYNTHESIS rtl/cdm_pkg.sv rtl/common/cdm_ram_sp.sv rtl/common/cdm_ram_1r1w.sv rtl/common/cdm_recip_pkg.sv rtl/common/cdm_recip.sv rtl/eqm/cdm_eqm_pkg.sv rtl/eqm/cdm_eqm_log_pkg.sv rtl/eqm/cdm_eqm_bias_pkg.sv rtl/eqm/cdm_eqm_log.sv rtl/eqm/cdm_eqm_db.sv rtl/eqm/cdm_eqm_bias.sv rtl/eqm/cdm_eqm_class.sv MUTANT_COPY --top cdm_eqm_mer
blackbox cdm_recip* cdm_ram_sp* cdm_ram_1r1w* cdm_eqm_log* cdm_eqm_db* cdm_eqm_bias* cdm_eqm_class*
prep -top cdm_eqm_mer
memory_map

# The extra pass reads the bit past the end of the error sum, which the
# language returns as unknown, and an if on unknown takes its else branch.
[match cdm_eqm_mer]
gold-nomatch noise_position
gate-nomatch noise_position

[collect cdm_eqm_mer]
join *

# The module has many small partitions, which the built-in solver takes
# without a process start each
[strategy sat]
use sat
depth 2
