# =============================================================================
# Makefile : lint, test and elaboration of Chertsey-DEMOD
# =============================================================================

include tools/tools.mk

PYTHON   ?= python3
SEED     ?= 1
JOBS     ?= $(shell nproc)
BUILD    := build
BUILDS   := $(basename $(notdir $(wildcard rtl/*.f)))
VERILATOR_LINT := verilator --lint-only -Wall
SLANG_LINT     := slang --quiet

.PHONY: all ci lint test elab versions clean

all: ci

ci: lint test elab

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
test:
	$(PYTHON) dv/run_tests.py --seed $(SEED) --jobs $(JOBS) \
	  --build $(BUILD)/tests --sim '$(SIM_RUN)' $(TESTS)

# -----------------------------------------------------------------------------
# Elaboration check
# -----------------------------------------------------------------------------
elab:
	@test -n "$(BUILDS)" || { echo "elab: no build file list in rtl/"; exit 1; }
	@set -e; for top in $(BUILDS); do \
	  echo "elab $$top"; \
	  $(call ELAB_CHECK,$$top,rtl/$$top.f); \
	done

versions:
	@$(TOOL_VERSIONS)

clean:
	rm -rf $(BUILD)
