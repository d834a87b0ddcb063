# =============================================================================
# Makefile : lint, tests, proofs and implementation of Chertsey-DEMOD
# =============================================================================

include tools/tools.mk

PYTHON   ?= python3
SEED     ?= 1
JOBS     ?= $(shell nproc)
BUILD    := build
BUILDS   := $(basename $(notdir $(wildcard rtl/*.f)))
VERILATOR_LINT := verilator --lint-only -Wall
SLANG_LINT     := slang --quiet

.PHONY: all ci lint test test-model doppler-model elab mutants mutants-relocate versions clean

all: ci

ci: lint test elab mutants formal coverage

# -----------------------------------------------------------------------------
# Lint of every shipped build (rtl/<top>.f)
# -----------------------------------------------------------------------------
lint:
	@test -n "$(BUILDS)" || { echo "lint: no build file list in rtl/"; exit 1; }
	@set -e; for top in $(BUILDS); do \
	  echo "lint $$top"; \
	  $(VERILATOR_LINT) -f rtl/$$top.f --top-module $$top; \
	  $(SLANG_LINT) -f rtl/$$top.f --top $$top; \
	done

# -----------------------------------------------------------------------------
# Unit and top-level tests
# -----------------------------------------------------------------------------
# Wall-clock limit of each step in seconds. The testbenches' cycle watchdogs
# end a hung run long before it on an idle machine.
TEST_TIMEOUT ?= 3600

# RECORD_TIMES=1 writes the wall times of the run into dv/test_times.txt,
# which sets the order of the next runs.
RECORD_TIMES ?=

# make test runs the CI tier, every test but those of dv/long_tests.txt, and
# make test-long runs only those. With TESTS, make test runs the matching
# tests of both tiers.
RUN_TESTS = $(PYTHON) dv/run_tests.py --seed $(SEED) --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
	  $(if $(RECORD_TIMES),--record-times) \
	  --build $(BUILD)/tests --sim '$(SIM_RUN)' --sim-random '$(SIM_RUN_RANDOM)' \
	  --cache $(BUILD)/tests/top_cache --top-build '$(SIM_TOP_BUILD)' \
	  --top-sim '$(SIM_TOP_RUN)' --top-sim-random '$(SIM_TOP_RUN_RANDOM)'

.PHONY: test-long test-all

test: test-model
	$(RUN_TESTS) --tier $(if $(TESTS),all,ci) $(TESTS)

test-long:
	$(RUN_TESTS) --tier long $(TESTS)

test-all: test-model
	$(RUN_TESTS) --tier all $(TESTS)

test-model:
	$(PYTHON) dv/model/test_model.py

doppler-model:
	$(PYTHON) dv/model/doppler_loop.py

# -----------------------------------------------------------------------------
# Elaboration check
# -----------------------------------------------------------------------------
elab:
	@test -n "$(BUILDS)" || { echo "elab: no build file list in rtl/"; exit 1; }
	@set -e; for top in $(BUILDS); do \
	  echo "elab $$top"; \
	  $(call ELAB_CHECK,$$top,rtl/$$top.f); \
	done

# -----------------------------------------------------------------------------
# Mutants of the units whose share of the table has joined CI
# -----------------------------------------------------------------------------
MUTANT_UNITS ?= $(shell cat dv/mutants/units.txt)

mutants:
	@test -n "$(MUTANT_UNITS)" || { echo "mutants: no unit listed"; exit 1; }
	$(PYTHON) scripts/mutants.py run --units $(MUTANT_UNITS) --jobs $(JOBS) \
	  --sim '$(SIM_RUN_MUTANT)' --build-check '$(SIM_BUILD)'

# Follows rows whose lines moved in a merge, and fails on a line gone
mutants-relocate:
	$(PYTHON) scripts/mutants.py relocate

# -----------------------------------------------------------------------------
# Formal proofs, every .sby under formal/
# -----------------------------------------------------------------------------
FORMAL_SBY := $(basename $(notdir $(wildcard formal/*.sby)))
FORMAL_DIR := $(abspath $(BUILD)/formal)

.PHONY: formal

formal:
	@test -n "$(FORMAL_SBY)" || { echo "formal: no proof in formal/"; exit 1; }
	@command -v sby > /dev/null || { echo "formal: sby not found"; exit 1; }
	@mkdir -p $(FORMAL_DIR)
	@printf '%s\n' $(FORMAL_SBY) | xargs -P $(JOBS) -I {} sh -c \
	  'cd formal && sby -f --prefix $(FORMAL_DIR)/{} {}.sby > $(FORMAL_DIR)/{}.log 2>&1; \
	  status=$$?; grep -h " DONE " $(FORMAL_DIR)/{}.log; \
	  test $$status -eq 0 || { echo "formal: {} failed, see $(FORMAL_DIR)/{}.log"; exit 1; }'

# -----------------------------------------------------------------------------
# Line and branch coverage of the RTL in Verilator
# -----------------------------------------------------------------------------
# The tests of dv/coverage_tests.txt, or those that TESTS names.
# COVERAGE_LIST= runs every test. COVERAGE_NO_RUN=1 runs nothing and merges
# the tests that passed in earlier runs in the build folder.
COVERAGE_BUILD   := $(BUILD)/cov
COVERAGE_LIST    ?= dv/coverage_tests.txt
COVERAGE_TIMEOUT ?= 2400
COVERAGE_NO_RUN  ?=
COVERAGE_ORDERED ?=

.PHONY: coverage coverage-full

coverage:
	$(PYTHON) scripts/coverage.py --seed $(SEED) --jobs $(JOBS) --build-jobs $(JOBS) \
	  --timeout $(COVERAGE_TIMEOUT) --build $(COVERAGE_BUILD) --list '$(COVERAGE_LIST)' \
	  $(if $(COVERAGE_NO_RUN),--no-run) $(if $(COVERAGE_ORDERED),--in-order) $(TESTS)

# Every test, outside CI, in the order of dv/coverage_full.txt. The longest
# top-level tests take over half an hour each in Verilator.
coverage-full:
	$(MAKE) coverage COVERAGE_LIST=dv/coverage_full.txt COVERAGE_ORDERED=1 COVERAGE_TIMEOUT=7200

# -----------------------------------------------------------------------------
# Synthesis of the full design and layout of one unit on ASAP7
# -----------------------------------------------------------------------------
include syn/macros.mk

SYN_TOP    ?= cdm_demod
UNIT       ?= cdm_vit
SYN_LISTS  := rtl/cdm_demod.f rtl/common/ram_macro.f
SYN_SDC    := syn/cdm.sdc
SLOW_LIBS   = $(addprefix $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_, \
                AO_RVT_SS_nldm_211120.lib.gz \
                INVBUF_RVT_SS_nldm_220122.lib.gz \
                OA_RVT_SS_nldm_211120.lib.gz \
                SEQ_RVT_SS_nldm_220123.lib \
                SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_LIBS    = $(SLOW_LIBS) $(RAM_MACRO_LIBS)
UNIT_SYN   := $(BUILD)/syn/$(UNIT)
PNR_DIR    := $(BUILD)/pnr/$(UNIT)
PNR_FINAL   = $(PNR_DIR)/results/asap7/$(UNIT)/base

.PHONY: synth pnr pnr-report

# Units laid out one by one, smallest first, and read back by pnr-report
PNR_UNITS := cdm_sdm cdm_tps cdm_outer cdm_vit cdm_fft cdm_ctrl cdm_fe cdm_trk cdm_eqm cdm_chest \
             cdm_acq

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	$(call SYNTH_RUN,$(SYN_TOP),$(SYN_LISTS),$(SYN_SDC),$(BUILD)/syn/$(SYN_TOP),$(SYN_LIBS))

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	$(call SYNTH_RUN,$(UNIT),$(SYN_LISTS),$(SYN_SDC),$(UNIT_SYN),$(SYN_LIBS))
	mkdir -p $(PNR_DIR)
	{ git rev-parse --short HEAD; git status --porcelain -- rtl syn tools | grep -q . && echo modified || echo clean; } \
	  | paste -sd ' ' > $(PNR_DIR)/commit.txt
	/usr/bin/time -f 'wall %e s' -o $(PNR_DIR)/time.txt \
	  $(MAKE) -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  UNIT=$(UNIT) \
	  UNIT_NETLIST=$(CURDIR)/$(UNIT_SYN)/$(UNIT).v \
	  UNIT_SDC=$(CURDIR)/$(SYN_SDC) \
	  OPENROAD_EXE=$(PNR_EXE) \
	  NUM_CORES=$(JOBS) \
	  WORK_HOME=$(CURDIR)/$(PNR_DIR)
	$(call EQUIV_RUN,$(UNIT),$(PNR_FINAL)/6_final.v,$(SYN_LISTS),$(SYN_LIBS),$(PNR_DIR)/eq,$(UNIT_SYN)/stages)

pnr-report:
	$(PYTHON) scripts/layout_report.py --build $(BUILD) $(PNR_UNITS)

# -----------------------------------------------------------------------------
# Netlist of the full design from unknown state through reset
# -----------------------------------------------------------------------------
# The netlist is synthesized again whenever a source or the SDC is newer. The
# cell models of the typical corner serve, since only the function is used.
# The signal lies on the AGC target in one case and 6 dB below it in the
# other, where the tuner word must move. Each case keeps its own build.
GATE_NETLIST  = $(BUILD)/syn/cdm_demod/cdm_demod.v
GATE_CELLS    = $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v))
GATE_SOURCES  = rtl/cdm_pkg.sv dv/tb/cdm_regs_pkg.sv $(GATE_CELLS) \
                $(shell cat rtl/macros/models.f) $(GATE_NETLIST) dv/unit/reset_unknown/tb.sv
RTL_SOURCES  := $(shell find rtl -name '*.sv' -o -name '*.f')
GATE_ARGS    ?=
GATE_RESET   := $(BUILD)/gate/reset
GATE_TUNER   := $(BUILD)/gate/reset_tuner

.PHONY: netlist-reset netlist-reset-target netlist-reset-tuner

$(GATE_NETLIST): $(RTL_SOURCES) $(SYN_SDC) tools/synth.tcl
	$(MAKE) synth SYN_TOP=cdm_demod

netlist-reset: netlist-reset-target netlist-reset-tuner

netlist-reset-target: $(GATE_NETLIST)
	@test -n "$(GATE_CELLS)" || { echo "netlist-reset: no cell models under FLOW_HOME"; exit 1; }
	mkdir -p $(GATE_RESET)
	$(PYTHON) dv/unit/reset_unknown/gen.py $(GATE_RESET)
	$(call GATE_SIM_RUN,tb,$(GATE_SOURCES),$(GATE_RESET),+outdir=$(GATE_RESET) $(GATE_ARGS))

netlist-reset-tuner: $(GATE_NETLIST)
	@test -n "$(GATE_CELLS)" || { echo "netlist-reset: no cell models under FLOW_HOME"; exit 1; }
	mkdir -p $(GATE_TUNER)
	$(PYTHON) dv/unit/reset_unknown_tuner/gen.py $(GATE_TUNER)
	$(call GATE_SIM_RUN,tb,$(GATE_SOURCES),$(GATE_TUNER),+outdir=$(GATE_TUNER) $(GATE_ARGS))

# -----------------------------------------------------------------------------
# One top-level test on the netlist of the full design
# -----------------------------------------------------------------------------
# The bench leaves out its monitors of inner nets. NETLIST_CYCLES, when not 0,
# stops the run at that cycle as a failure, with its progress printed.
NETLIST_TEST    ?= top_2k_qpsk
NETLIST_CYCLES  ?= 0
NETLIST_DIR      = $(BUILD)/gate/$(NETLIST_TEST)
NETLIST_SOURCES  = -f dv/top/cdm_top_netlist.f $(GATE_CELLS) $(shell cat rtl/macros/models.f) \
                   $(GATE_NETLIST)

.PHONY: netlist-top

netlist-top: $(GATE_NETLIST)
	@test -n "$(GATE_CELLS)" || { echo "netlist-top: no cell models under FLOW_HOME"; exit 1; }
	$(call GATE_SIM_RUN,tb,$(NETLIST_SOURCES),$(NETLIST_DIR),+test=$(NETLIST_TEST) +seed=$(SEED) \
	  +outdir=$(NETLIST_DIR) +max_cycles=$(NETLIST_CYCLES))
	$(PYTHON) dv/top/$(NETLIST_TEST)/check.py $(NETLIST_DIR)

versions:
	@$(TOOL_VERSIONS)

clean:
	rm -rf $(BUILD)
