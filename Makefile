# Cretonne-TAM

SHELL := bash
export CTM_ROOT := $(CURDIR)
BUILD := $(CURDIR)/build
PIN_F := rtl/ctm_top_pin.f

# Tests, and those listed as known issues whose failure does not fail the run
TESTS := $(sort $(notdir $(patsubst %/files.f,%,$(wildcard dv/tb_*/files.f))))
KNOWN_FAIL := $(shell sed -n 's/^:\(tb_[a-z0-9_]*\): .*/\1/p' doc/known_issues.rst 2>/dev/null)

LINT_WAIVERS := rtl/lint_waivers.vlt

.PHONY: all lint test elab model mutants targets-full clean $(addprefix test-,$(TESTS))

all: lint test elab

# slang waivers:
#   unused       unused signals are gathered in unused_* sinks for Verilator, the package serves
#                both builds, and ctm_ram_1r1w is used only by the memory-fed build
#   sign-*, *-mismatch  integer and enum constants compared with unsigned vectors; Verilator's
#                -Wall width checks cover these comparisons
#   case-default case statements over every value of a state enum
SLANG_WAIVERS := -Wno-unused -Wno-sign-compare -Wno-sign-conversion -Wno-arith-op-mismatch \
  -Wno-bitwise-op-mismatch -Wno-comparison-mismatch -Wno-case-default

lint:
	verilator --lint-only -Wall $(LINT_WAIVERS) -f $(PIN_F) --top-module ctm_top_pin
	slang -f $(PIN_F) --top ctm_top_pin -Weverything $(SLANG_WAIVERS)

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log syn/elab.ys

test:
	KNOWN_FAIL="$(KNOWN_FAIL)" scripts/run_tests.sh $(TESTS)

$(addprefix test-,$(TESTS)): test-%:
	scripts/run_test.sh $*

# The full-size target measurement, outside CI
targets-full:
	TEST_ARGS=+full scripts/run_test.sh tb_top_targets

model:
	scripts/run_models.sh

mutants:
	scripts/run_mutants.sh

clean:
	rm -rf $(BUILD)

# Mutants of the units whose own tests pass, run by CI
mutants-ci:
	scripts/run_mutants.sh $(MUTANT_UNITS)

# Synthesis and layout of the layout configuration, outside CI
FLOW_HOME ?= /opt/orfs/flow
FLOW_WORK := $(BUILD)/flow

FLOW_ARGS := -C $(FLOW_WORK) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(FLOW_WORK)
FLOW_RESULTS := $(FLOW_WORK)/results/asap7/ctm_top_pin_b1h8/base
TIMING_WORK := $(BUILD)/timing
flow_var = $$($(MAKE) -s --no-print-directory $(FLOW_ARGS) print-$(1) | sed -n 's/^$(1): //p')

.PHONY: synth pnr timing

synth pnr:
	mkdir -p $(FLOW_WORK)
	$(MAKE) $(FLOW_ARGS) $(if $(filter synth,$@),synth,)

# Time the synthesized netlist at the slow and fast corners
timing: synth
	mkdir -p $(TIMING_WORK)
	set -o pipefail; NETLIST=$(FLOW_RESULTS)/1_2_yosys.v SDC_FILE=$(CURDIR)/syn/constraint.sdc \
	  DESIGN_NAME=ctm_top_pin REPORT_DIR=$(TIMING_WORK) \
	  WC_LIB_FILES="$(call flow_var,WC_LIB_FILES)" BC_LIB_FILES="$(call flow_var,BC_LIB_FILES)" \
	  sta -no_splash -exit syn/timing.tcl 2>&1 | tee $(TIMING_WORK)/timing.log
