# =============================================================================
# tools.mk : team tool commands for the Makefile
# =============================================================================

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------
# Templates filled by dv/run_tests.py with {filelist}, {top}, {seed}, {outdir}
SIM_RUN        = poppy sim -f {filelist} --top {top} --seed {seed} +outdir={outdir}
SIM_RUN_RANDOM = poppy sim -f {filelist} --top {top} --seed {seed} --two-state=random:{seed} --two-state-module {random_module} +outdir={outdir}

# The top-level testbench is built once into the cache folder {cache}, and
# every run with the same options reuses that build. +test chooses the test.
SIM_TOP_BUILD      = poppy sim --cache {cache} -f {filelist} --top {top} +list_tests
SIM_TOP_RUN        = poppy sim --cache {cache} -f {filelist} --top {top} --seed {seed} +test={test} +seed={seed} +outdir={outdir}
SIM_TOP_RUN_RANDOM = poppy sim --cache {cache} -f {filelist} --top {top} --seed {seed} --two-state=random:{seed} --two-state-module {random_module} +test={test} +seed={seed} +outdir={outdir}

# Netlist run of the testbench top $(1) on the sources $(2) in folder $(3),
# with the plusargs $(4). Paths and timing checks are off, and every cell
# register and macro word starts unknown.
GATE_SIM_RUN   = mkdir -p $(3) && /usr/bin/time -f 'wall %e s' -o $(3)/time.txt \
                 poppy sim -nospecify --timescale 1ns/1ps --cache $(3)/cache --top $(1) $(2) $(4) \
                 > $(3)/sim.log 2>&1; status=$$?; grep -E '^(ERROR|[0-9]+ times|reset low|tuner word|acquisition|[0-9]+ cycles)' $(3)/sim.log; \
                 cat $(3)/time.txt; echo "simulator exit $$status"; \
                 test $$status -eq 0 && grep -qx 'TEST PASSED' $(3)/sim.log

# -----------------------------------------------------------------------------
# Elaboration check
# -----------------------------------------------------------------------------
# Refuses latches, combinational loops, undriven and multiply driven nets
ELAB_CHECK     = gatesyn lint --rules chip --no-latches --top $(1) -f $(2)

# -----------------------------------------------------------------------------
# Versions recorded by make versions
# -----------------------------------------------------------------------------
TOOL_VERSIONS  = poppy --version; gatesyn --version; eqcheck --version; laypnr -version

# Build without running, to tell a fault that does not compile from a kill
SIM_BUILD      = poppy sim --lint-only -f {filelist} --top {top}

# Mutant run, ended by the first error since that already fails the test
SIM_RUN_MUTANT = poppy sim --stop-after-errors 1 -f {filelist} --top {top} --seed {seed} +outdir={outdir}

# -----------------------------------------------------------------------------
# Synthesis, layout and equivalence
# -----------------------------------------------------------------------------
# Synthesis of $(1) from the file lists $(2) with the SDC $(3) into folder $(4),
# on the Liberty files $(5)
SYNTH_RUN      = mkdir -p $(4) && /usr/bin/time -f 'wall %e s' -o $(4)/time.txt \
                 gatesyn tools/synth.tcl $(1) "$(2)" $(3) $(4) $(JOBS) $(5) > $(4)/synth.log 2>&1 \
                 || { tail -30 $(4)/synth.log; exit 1; }; \
                 grep -E '^(cells|registers|area|worst slack|total negative slack|cpu|peak memory) ' $(4)/synth.log \
                 | sort -u > $(4)/summary.txt; cat $(4)/time.txt >> $(4)/summary.txt; cat $(4)/summary.txt

# The router runs the stock layout flow in place of OpenROAD
PNR_EXE        = $(shell command -v laypnr)

# Equivalence of the routed netlist $(2) of top $(1) with its RTL, the file
# lists $(3) and Liberty files $(4), in folder $(5) with the synthesis stages $(6).
# The checker takes its inputs from a folder below the one it runs in. Only
# exit 0 counts as proved, and result.txt holds the outcome in plain words.
define EQUIV_RUN
rm -rf $(5) && mkdir -p $(5)/in && cp $(2) $(5)/in/net.v && cp -r $(6) $(5)/in/stages
gatesyn ref --top $(1) -D CDM_MACROS $(addprefix --lib ,$(4)) -o $(5)/in/ref.v $(addprefix -f ,$(3)) > $(5)/ref.log 2>&1 || { tail -20 $(5)/ref.log; exit 1; }
printf '%s\n' \
  "input_paths:" \
  "  - ['in/ref.v', 'in/ref.v.boxes']" \
  "  - ['in/net.v', 'in/ref.v.boxes']" \
  "verilog_design1_top: '$(1)'" \
  "verilog_design2_top: '$(1)'" \
  "liberty_files: [$(subst $(EQUIV_SPACE),$(EQUIV_COMMA) ,$(strip $(foreach lib,$(4),'$(lib)')))]" \
  "mode: replace" \
  "golden_x: free" \
  "coarse_cells: true" \
  "clock: ['i_clk']" \
  "hints: ['in/stages']" \
  "report_json: 'report.json'" \
  "budget_wall_s: 3000" > $(5)/job.yaml
cd $(5) && /usr/bin/time -f 'wall %e s' -o time.txt eqcheck --config job.yaml > eqcheck.log 2>&1; \
  status=$$?; tail -5 eqcheck.log; cat time.txt; echo "eqcheck exit $$status"; \
  if test $$status -eq 0; then echo "equivalence proved" > result.txt; \
  else echo "equivalence not proved, exit $$status" > result.txt; fi; test $$status -eq 0
endef
EQUIV_COMMA := ,
EQUIV_EMPTY :=
EQUIV_SPACE := $(EQUIV_EMPTY) $(EQUIV_EMPTY)
