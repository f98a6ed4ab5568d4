# =============================================================================
# Makefile : lint, elab, test, mutants, model and synth targets
# =============================================================================

SHELL     := /bin/bash
HWD_ROOT  := $(abspath .)
BUILD     ?= $(HWD_ROOT)/build
JOBS      ?= $(shell nproc)
export HWD_ROOT

RTL_F     := rtl/hwd_dcoh.f
MACRO_F   := rtl/macros.f
TOP       := hwd_dcoh

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

.PHONY: all lint lint-verilator lint-slang elab test mutants model synth clean

all: lint elab test

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall lint/verilator.vlt $(MACRO_F:%=-f %) -f $(RTL_F) --top-module $(TOP)

lint-slang:
	$(SLANG) -q --top $(TOP) -f $(MACRO_F) -f $(RTL_F)

# -----------------------------------------------------------------------------
# Structural check
# -----------------------------------------------------------------------------

elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------

test:
	@set -o pipefail; mkdir -p $(BUILD); top=0; unit=0; \
	bash dv/run_tests.sh $(BUILD)/test | tee $(BUILD)/test.summary || top=1; \
	bash dv/unit/run_unit.sh $(BUILD)/unit | tee $(BUILD)/unit.summary || unit=1; \
	tail -n 1 $(BUILD)/test.summary $(BUILD)/unit.summary | \
	  awk '/passed,/ { p += $$1; f += $$3 } END { printf "%d passed, %d failed\n", p, f }'; \
	[ $$top -eq 0 ] && [ $$unit -eq 0 ]

# -----------------------------------------------------------------------------
# Mutants of the units in CI
# -----------------------------------------------------------------------------

mutants:
	HWD_MUTANT_JOBS=$(JOBS) bash dv/mutants/run.sh --ci $(BUILD)/mutants

# -----------------------------------------------------------------------------
# Protocol models, outside CI
# -----------------------------------------------------------------------------

model:
	command -v rumur >/dev/null || (apt-get update -qq && apt-get install -y -qq rumur)
	bash dv/model/run.sh $(BUILD)/model

# -----------------------------------------------------------------------------
# Synthesis and timing
# -----------------------------------------------------------------------------

synth:
	bash syn/run_synth.sh $(BUILD)/synth

clean:
	rm -rf $(BUILD)
