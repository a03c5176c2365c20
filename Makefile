# Cretonne-TAM

SHELL := bash
export CTM_ROOT := $(CURDIR)
BUILD := $(CURDIR)/build
PIN_F := rtl/ctm_top_pin.f
MEM_F := rtl/ctm_top_mem.f
WRAPPER_F := rtl/ctm_wrapper.f

# Tests, and those listed as known issues whose failure does not fail the run. The full-size
# commit tests build a second full-size simulator, which does not fit the CPU time of CI, so they
# run in make commit-full instead.
FULL_TESTS := tb_top_commit_reset tb_top_commit_open tb_top_commit_bound
ALL_TESTS := $(sort $(notdir $(patsubst %/,%,$(dir $(wildcard dv/tb_*/files.f dv/tb_*/build)))))
TESTS := $(filter-out $(FULL_TESTS),$(ALL_TESTS))
KNOWN_FAIL := $(shell sed -n 's/^:\(tb_[a-z0-9_]*\): .*/\1/p' doc/known_issues.rst 2>/dev/null)

LINT_WAIVERS := rtl/lint_waivers.vlt
TB_WAIVERS := dv/lint_waivers.vlt
LINT_BUILD := $(BUILD)/lint

# Testbench lint: every top-level testbench with code of its own, those that elaborate each part of
# the two harnesses, and every unit testbench. tb_top_wrap_behind, tb_top_lifo_clock, tb_top_hunt
# and tb_mem_wrap elaborate the wrapped cores, with the LIFO's functional clock running in
# tb_top_lifo_clock and tied low in the others. gate_smoke is linted from dv/gate_smoke/lint, where
# a stand-in with the netlist's flat ports takes the place of the netlist. That lints its top level,
# its ctm_top_pin shim and the environment at its size, but not the netlist or the cell models.
# tb_top_targets has a part of its own. tb_top_commit_reset is linted at full size, which takes
# about as long as tb_top_targets.
TB_LINT_TOPS := tb_top_smoke tb_top_wrap_behind tb_top_lifo_clock tb_top_hunt gate_smoke \
  tb_mem_host tb_mem_wrap tb_top_end_stall tb_mem_end_stall tb_mem_commit_reset \
  tb_top_commit_reset
UNIT_TBS := $(sort $(notdir $(patsubst %/files.f,%,$(shell grep -L 'rtl/ctm_top_' dv/tb_*/files.f))))
TB_LINT := verilator --lint-only -Wall --timing $(LINT_WAIVERS) $(TB_WAIVERS)

.PHONY: all lint lint-pin lint-mem lint-wrapper lint-tb lint-tb-small lint-tb-targets lint-format test elab \
  commit-full \
  model rl-check mutants targets-full hunt coverage clean misr-distance $(addprefix test-,$(ALL_TESTS))

all: lint test elab

# slang waivers:
#   unused       unused signals are gathered in unused_* sinks for Verilator, the package serves
#                both builds, and ctm_ram_1r1w is used only by the memory-fed build
#   sign-*, *-mismatch  integer and enum constants compared with unsigned vectors; Verilator's
#                -Wall width checks cover these comparisons
#   case-default case statements over every value of a state enum
SLANG_WAIVERS := -Wno-unused -Wno-sign-compare -Wno-sign-conversion -Wno-arith-op-mismatch \
  -Wno-bitwise-op-mismatch -Wno-comparison-mismatch -Wno-case-default

# Synchronous use of an asynchronously asserted reset (SYNCASYNCNET), checked alone on the logic
# with SYNTHESIS defined. Verilator takes the disable condition of every assertion as a synchronous
# use of its reset, so the -Wall passes waive the rule and these passes check it.
RESET_LINT := verilator --lint-only -DSYNTHESIS -Wno-lint -Wno-style -Wwarn-SYNCASYNCNET \
  $(LINT_WAIVERS)

# The parts are independent, so make -j runs them side by side. The full-size testbench lint is
# the longest, so it goes first and the other testbenches go after the two builds.
lint: lint-tb-targets lint-pin lint-mem lint-tb-small lint-wrapper lint-tb lint-format

lint-pin:
	verilator --lint-only -Wall $(LINT_WAIVERS) -f $(PIN_F) --top-module ctm_top_pin
	$(RESET_LINT) -f $(PIN_F) --top-module ctm_top_pin
	slang -f $(PIN_F) --top ctm_top_pin -Weverything $(SLANG_WAIVERS)

lint-mem:
	verilator --lint-only -Wall $(LINT_WAIVERS) -f $(MEM_F) --top-module ctm_top_mem
	$(RESET_LINT) -f $(MEM_F) --top-module ctm_top_mem
	slang -f $(MEM_F) --top ctm_top_mem -Weverything $(SLANG_WAIVERS)

lint-wrapper:
	verilator --lint-only -Wall $(LINT_WAIVERS) -f $(WRAPPER_F) --top-module ctm_wrapper
	slang -f $(WRAPPER_F) --top ctm_wrapper -Weverything $(SLANG_WAIVERS)
	verilator --lint-only -Wall $(LINT_WAIVERS) -f $(WRAPPER_F) --top-module ctm_wrapper -GCLOCK_CELL2=1
	slang -f $(WRAPPER_F) --top ctm_wrapper -Weverything $(SLANG_WAIVERS) -G CLOCK_CELL2=1
	$(RESET_LINT) -f $(WRAPPER_F) --top-module ctm_wrapper
	$(RESET_LINT) -f $(WRAPPER_F) --top-module ctm_wrapper -GCLOCK_CELL2=1

lint-tb: lint-tb-targets lint-tb-small

# Every RTL file must be as verible-verilog-format writes it with its default options
lint-format:
	@status=0; \
	for file in $(wildcard rtl/*/*.sv); do \
	  verible-verilog-format --verify $$file >/dev/null 2>&1 || \
	    { echo "lint-format: $$file differs from verible-verilog-format"; status=1; }; \
	done; \
	[ $$status = 0 ] && echo "lint-format: every RTL file as Verible writes it"; \
	exit $$status

# Lint every testbench before failing, so that one run lists all warnings. A testbench with a lint
# folder is prepared and read from there.
lint-tb-small:
	@mkdir -p $(LINT_BUILD)
	@status=0; \
	for tb in $(TB_LINT_TOPS); do \
	  echo "lint $$tb"; \
	  dir=dv/$$tb; \
	  if [ -d $$dir/lint ]; then dir=$$dir/lint; fi; \
	  $$dir/prepare $(LINT_BUILD)/test/$$tb/gen >$(LINT_BUILD)/$$tb.prepare.log 2>&1 || \
	    { cat $(LINT_BUILD)/$$tb.prepare.log; status=1; continue; }; \
	  CTM_BUILD=$(LINT_BUILD) $(TB_LINT) -f $$dir/files.f --top-module $$tb || status=1; \
	done; \
	for tb in $(UNIT_TBS); do \
	  echo "lint $$tb"; \
	  $(TB_LINT) -f dv/$$tb/files.f --top-module $$tb || status=1; \
	done; \
	exit $$status

# The 136 endpoints of tb_top_targets take Verilator about two minutes and 5 GB
lint-tb-targets:
	@mkdir -p $(LINT_BUILD)
	@echo "lint tb_top_targets"
	@dv/tb_top_targets/prepare $(LINT_BUILD)/test/tb_top_targets/gen \
	  >$(LINT_BUILD)/tb_top_targets.prepare.log 2>&1 || \
	  { cat $(LINT_BUILD)/tb_top_targets.prepare.log; exit 1; }
	@CTM_BUILD=$(LINT_BUILD) $(TB_LINT) -f dv/tb_top_targets/files.f --top-module tb_top_targets

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log syn/elab.ys

test:
	KNOWN_FAIL="$(KNOWN_FAIL)" scripts/run_tests.sh $(TESTS)

$(addprefix test-,$(ALL_TESTS)): test-%:
	scripts/run_test.sh $*

# Shortest cancelling distance of two single-bit errors for every chain pair of the MISR
misr-distance:
	python3 scripts/misr_distance.py

# RTL lines, branches and the test plan's cover points, from the data of the last make test
coverage:
	scripts/run_coverage.sh $(TESTS)

# The full-size commit tests, outside CI, on one simulator built once
commit-full:
	scripts/run_tests.sh $(FULL_TESTS)

# The full-size target measurement and run-length figures, outside CI
targets-full:
	TEST_ARGS=+full scripts/run_test.sh tb_rl_figures
	TEST_ARGS=+full scripts/run_test.sh tb_top_targets

# Random programs of tb_top_hunt on seeds 1 to 200 in its default, weighted and signature
# configurations, outside CI
HUNT_JOBS ?= 4

hunt:
	HUNT_JOBS=$(HUNT_JOBS) scripts/run_hunt.sh

model:
	scripts/run_models.sh

# The run-length checker alone, which make model also runs
rl-check:
	@mkdir -p $(BUILD)/model
	python3 dv/tools/ctm_rl_check.py --random 2000 --seed 1 --out $(BUILD)/model/rl_random.txt \
	  dv/tests/cases/rl_example.txt

# SymbiYosys proofs of dv/formal, and their properties in simulation
.PHONY: formal
formal:
	scripts/run_formal.sh

mutants:
	scripts/run_mutants.sh

clean:
	rm -rf $(BUILD)

# The mutants that CI runs: every row of dv/mutants/mutants.tsv unless MUTANT_UNITS names units
mutants-ci:
	scripts/run_mutants.sh $(MUTANT_UNITS)

# Synthesis and layout of the layout configuration, outside CI
FLOW_HOME ?= /opt/orfs/flow
FLOW_WORK := $(BUILD)/flow

FLOW_ARGS := -C $(FLOW_WORK) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(FLOW_WORK)
FLOW_RESULTS := $(FLOW_WORK)/results/asap7/ctm_top_pin_b1h8/base
TIMING_WORK := $(BUILD)/timing
flow_var = $$($(MAKE) -s --no-print-directory $(FLOW_ARGS) $(2) print-$(1) | sed -n 's/^$(1): //p')

.PHONY: synth synth-layout pnr timing

# Layout outside CI. The layout configuration is too large to route whole here, so each of its
# units is placed and routed alone, from the same config and SDC, and timed after routing.
PNR_WORK := $(BUILD)/pnr
PNR_UNITS := endpoint sequencer fab_root tp_ingress tp_egress fab_hop fab_hop_last framer \
  rl_decode bcast_root egress tap host
PNR_JOBS ?= 4
PNR_CORES ?= 2
PNR_CORES_endpoint ?= 4
pnr_results = $(PNR_WORK)/$(1)/results/asap7/ctm_layout_$(1)/base

pnr:
	mkdir -p $(PNR_WORK)
	-$(MAKE) -k -j$(PNR_JOBS) $(addprefix pnr-,$(PNR_UNITS))
	scripts/pnr_summary.sh $(PNR_WORK) $(PNR_UNITS) | tee $(PNR_WORK)/summary.txt

# Run the flow serially, because in a parallel make its floorplan and route SDC files have no rule
pnr-%:
	rm -rf $(PNR_WORK)/$*
	mkdir -p $(PNR_WORK)/$* $(FLOW_WORK)
	@echo "pnr $*: flow started"
	MAKEFLAGS= $(MAKE) -C $(PNR_WORK)/$* \
	  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_WORK)/$* \
	  CTM_UNIT=$* CTM_SIZE=layout NUM_CORES=$(or $(PNR_CORES_$*),$(PNR_CORES)) \
	  >$(PNR_WORK)/$*/flow.log 2>&1
	@echo "pnr $*: flow done, timing"
	ODB_FILE=$(call pnr_results,$*)/6_final.odb SPEF_FILE=$(call pnr_results,$*)/6_final.spef \
	  NETLIST=$(call pnr_results,$*)/6_final.v SDC_FILE=$(CURDIR)/syn/constraint.sdc \
	  DESIGN_NAME="$(call flow_var,DESIGN_NAME,CTM_UNIT=$* CTM_SIZE=layout)" \
	  REPORT_DIR=$(PNR_WORK)/$* \
	  WC_LIB_FILES="$(call flow_var,WC_LIB_FILES,CTM_UNIT=$* CTM_SIZE=layout)" \
	  BC_LIB_FILES="$(call flow_var,BC_LIB_FILES,CTM_UNIT=$* CTM_SIZE=layout)" \
	  openroad -no_splash -exit syn/timing.tcl >$(PNR_WORK)/$*/timing.log 2>&1

synth-layout:
	mkdir -p $(FLOW_WORK)
	$(MAKE) $(FLOW_ARGS) synth

# Time the layout configuration at the slow and fast corners
timing: synth-layout
	mkdir -p $(TIMING_WORK)
	set -o pipefail; NETLIST=$(FLOW_RESULTS)/1_2_yosys.v SDC_FILE=$(CURDIR)/syn/constraint.sdc \
	  DESIGN_NAME=ctm_top_pin REPORT_DIR=$(TIMING_WORK) \
	  WC_LIB_FILES="$(call flow_var,WC_LIB_FILES)" BC_LIB_FILES="$(call flow_var,BC_LIB_FILES)" \
	  sta -no_splash -exit syn/timing.tcl 2>&1 | tee $(TIMING_WORK)/timing.log

# Gate-level checks of the netlist at the size of tb_top_smoke, outside CI. Their folders,
# dv/gate_smoke and dv/gate_reset, fall outside the dv/tb_* list, so make test leaves them out.
GATE_NETLIST := $(FLOW_WORK)/results/asap7/ctm_gate_b2h3/base/1_2_yosys.v

.PHONY: gate

gate:
	mkdir -p $(FLOW_WORK)
	$(MAKE) $(FLOW_ARGS) CTM_UNIT=gate $(GATE_NETLIST)
	FLOW_HOME=$(FLOW_HOME) CTM_BUILD=$(BUILD) scripts/run_gate.sh $(GATE_NETLIST)

# Full-size synthesis and timing, outside CI. One Yosys run cannot hold 136 endpoints, so the
# endpoint, the fabric and the root (everything else) are synthesized apart from one configuration
# and SDC, flat for timing and the sum, and with their hierarchy kept for the cell table.
SYNTH_WORK := $(BUILD)/synth
SYNTH_UNITS := endpoint fabric root
SYNTH_JOBS ?= 4
FULL_ENDPOINTS := 136
unit_netlist = $(FLOW_WORK)/results/asap7/ctm_full_$(subst -,_,$(1))/base/1_2_yosys.v

synth:
	mkdir -p $(SYNTH_WORK) $(FLOW_WORK)
	$(MAKE) -j$(SYNTH_JOBS) $(addprefix synth-time-,$(SYNTH_UNITS)) \
	  $(addprefix synth-run-,$(addsuffix -parts,$(SYNTH_UNITS)))
	scripts/synth_cells.sh $(FLOW_WORK)/reports/asap7 $(FULL_ENDPOINTS) | tee $(SYNTH_WORK)/cells.txt
	for unit in $(SYNTH_UNITS); do echo "$$unit"; sed -n '/^clock/,/^crossings BC/p' \
	  $(SYNTH_WORK)/$$unit/timing.log; done | tee $(SYNTH_WORK)/timing.txt

synth-run-%:
	mkdir -p $(FLOW_WORK)
	$(MAKE) $(FLOW_ARGS) CTM_UNIT=$(firstword $(subst -, ,$*)) \
	  CTM_PARTS=$(if $(findstring -parts,$*),1,) $(call unit_netlist,$*)

# Time one unit. OpenSTA rejects parameters on the root's blackboxed instances, so they are dropped.
synth-time-%: synth-run-%
	mkdir -p $(SYNTH_WORK)/$*
	perl -0pe 's/\b(ctm_endpoint|ctm_fabric) #\((?:\s*\.\w+\([^()]*\),?)*\s*\)/$$1/g' \
	  $(call unit_netlist,$*) >$(SYNTH_WORK)/$*/netlist.v
	set -o pipefail; NETLIST=$(SYNTH_WORK)/$*/netlist.v SDC_FILE=$(CURDIR)/syn/constraint.sdc \
	  DESIGN_NAME="$(call flow_var,DESIGN_NAME,CTM_UNIT=$*)" REPORT_DIR=$(SYNTH_WORK)/$* \
	  WC_LIB_FILES="$(call flow_var,WC_LIB_FILES)" BC_LIB_FILES="$(call flow_var,BC_LIB_FILES)" \
	  sta -no_splash -exit syn/timing.tcl >$(SYNTH_WORK)/$*/timing.log 2>&1
