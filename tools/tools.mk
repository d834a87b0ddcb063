# =============================================================================
# tools.mk : team tool commands for the Makefile
# =============================================================================

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------
# Templates filled by dv/run_tests.py with {filelist}, {top}, {seed}, {outdir}
SIM_RUN        = poppy sim -f {filelist} --top {top} --seed {seed} +outdir={outdir}
SIM_RUN_RANDOM = poppy sim -f {filelist} --top {top} --seed {seed} --two-state=random:{seed} --two-state-module {random_module} +outdir={outdir}

# -----------------------------------------------------------------------------
# Elaboration check
# -----------------------------------------------------------------------------
# Refuses latches, combinational loops, undriven and multiply driven nets
ELAB_CHECK     = gatesyn lint --rules chip --no-latches --top $(1) -f $(2)

# -----------------------------------------------------------------------------
# Versions recorded by make versions
# -----------------------------------------------------------------------------
TOOL_VERSIONS  = poppy --version; gatesyn --version; eqcheck --version; laypnr -version
