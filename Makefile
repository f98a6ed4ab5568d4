# =============================================================================
# Makefile : build, check, test and implementation targets
# =============================================================================

SHELL     := /bin/bash
HWD_ROOT  := $(abspath .)
BUILD     ?= $(HWD_ROOT)/build
JOBS      ?= $(shell nproc)
export HWD_ROOT

RTL_F     := rtl/hwd_dcoh.f
MACRO_F   := rtl/macros.f
TOP       := hwd_dcoh

COVERAGE_KINDS := --coverage-line --coverage-user

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

.PHONY: all lint lint-verilator lint-slang elab test coverage mutants model formal synth pnr gls clean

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

# The top-level and unit testbenches build and run side by side, each with
# its own summary, which is printed once both have finished. The top-level
# model is instrumented, so its tests also write the data make coverage reads.
test:
	@mkdir -p $(BUILD); start=$$(date +%s); \
	HWD_TEST_COVERAGE="$(COVERAGE_KINDS)" HWD_TEST_JOBS=$(JOBS) bash dv/run_tests.sh $(BUILD)/test > $(BUILD)/test.summary 2>&1 & \
	top_pid=$$!; \
	bash dv/unit/run_unit.sh $(BUILD)/unit > $(BUILD)/unit.summary 2>&1 & \
	unit_pid=$$!; \
	wait $$top_pid; top=$$?; wait $$unit_pid; unit=$$?; \
	cat $(BUILD)/test.summary $(BUILD)/unit.summary; \
	tail -q -n 1 $(BUILD)/test.summary $(BUILD)/unit.summary | \
	  awk '/passed,/ { p += $$1; f += $$3; n++ } END { if (n != 2) f++; printf "%d passed, %d failed\n", p, f }'; \
	echo "make test took $$(( $$(date +%s) - start )) s"; \
	[ $$top -eq 0 ] && [ $$unit -eq 0 ]

# -----------------------------------------------------------------------------
# Line, branch and functional coverage of the top-level tests
# -----------------------------------------------------------------------------

# Reads the data of make test when it matches the sources, and otherwise
# builds and runs the top-level tests itself.
coverage:
	HWD_COVERAGE_KINDS="$(COVERAGE_KINDS)" HWD_COVERAGE_FROM=$(BUILD)/test \
	  HWD_TEST_JOBS=$(JOBS) HWD_BUILD_JOBS=$(JOBS) bash dv/coverage.sh $(BUILD)/coverage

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
# Block proofs
# -----------------------------------------------------------------------------

formal:
	bash dv/formal/run.sh $(BUILD)/formal

# -----------------------------------------------------------------------------
# Synthesis and timing
# -----------------------------------------------------------------------------

synth:
	bash syn/run_synth.sh $(BUILD)/synth

# -----------------------------------------------------------------------------
# Unit layouts at the small size configuration, outside CI
# -----------------------------------------------------------------------------

pnr:
	bash syn/run_pnr.sh $(BUILD)/pnr

# -----------------------------------------------------------------------------
# Gate-level checks of the small size configuration, outside CI
# -----------------------------------------------------------------------------

gls:
	bash syn/run_gls.sh $(BUILD)/gls

clean:
	rm -rf $(BUILD)
