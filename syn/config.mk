# Layout configuration, one of its units, a unit of the full-size build or the gate-level test size

export PLATFORM = asap7

export CTM_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(shell sed -e '/^-f/d' -e '/^+incdir/d' -e 's|$${CTM_ROOT}|$(CTM_ROOT)|' \
  $(CTM_ROOT)/rtl/pkg.f $(CTM_ROOT)/rtl/prim.f $(CTM_ROOT)/rtl/units.f)
export VERILOG_INCLUDE_DIRS = $(CTM_ROOT)/rtl/pkg
export VERILOG_DEFINES = -D CTM_ASAP7

# Select the top and its size. CTM_SIZE = layout takes the unit from the layout configuration,
# one branch of eight hops, instead of the full-size build.
CTM_UNIT ?=
CTM_SIZE ?= full
ifeq ($(CTM_SIZE),layout)
ctm_branches := 1
ctm_hops := 8
ctm_last_ep := 7
else
ctm_branches := 8
ctm_hops := 17
ctm_last_ep := 135
endif
ctm_fabric_params := NUM_BRANCHES $(ctm_branches) HOPS $(ctm_hops)

ifeq ($(CTM_UNIT),)
export DESIGN_NAME = ctm_top_pin
export DESIGN_NICKNAME = ctm_top_pin_b1h8
export VERILOG_TOP_PARAMS = NUM_BRANCHES 1 HOPS 8
else ifeq ($(CTM_UNIT),endpoint)
export DESIGN_NAME = ctm_endpoint
export DESIGN_NICKNAME = ctm_$(CTM_SIZE)_endpoint
export VERILOG_TOP_PARAMS = EP_ID $(ctm_last_ep) CHANS 16 BRANCHES $(ctm_branches) \
  BRANCH_HOPS $(ctm_hops)
else ifeq ($(CTM_UNIT),fabric)
export DESIGN_NAME = ctm_fabric
export DESIGN_NICKNAME = ctm_$(CTM_SIZE)_fabric
export VERILOG_TOP_PARAMS = $(ctm_fabric_params)
else ifeq ($(CTM_UNIT),root)
export DESIGN_NAME = ctm_top_pin
export DESIGN_NICKNAME = ctm_$(CTM_SIZE)_root
export VERILOG_TOP_PARAMS = $(ctm_fabric_params)
export SYNTH_BLACKBOXES = ctm_endpoint ctm_fabric
else ifneq ($(filter fab_root sequencer,$(CTM_UNIT)),)
export DESIGN_NAME = ctm_$(CTM_UNIT)
export DESIGN_NICKNAME = ctm_$(CTM_SIZE)_$(CTM_UNIT)
export VERILOG_TOP_PARAMS = $(ctm_fabric_params)
else ifeq ($(CTM_UNIT),bcast_root)
export DESIGN_NAME = ctm_bcast_root
export DESIGN_NICKNAME = ctm_$(CTM_SIZE)_bcast_root
export VERILOG_TOP_PARAMS = NUM_BRANCHES $(ctm_branches)
else ifeq ($(CTM_UNIT),fab_hop_last)
export DESIGN_NAME = ctm_fab_hop
export DESIGN_NICKNAME = ctm_$(CTM_SIZE)_fab_hop_last
export VERILOG_TOP_PARAMS = LAST 1
else ifneq ($(filter fab_hop tp_ingress framer rl_decode tp_egress egress tap,$(CTM_UNIT)),)
export DESIGN_NAME = ctm_$(CTM_UNIT)
export DESIGN_NICKNAME = ctm_$(CTM_SIZE)_$(CTM_UNIT)
export VERILOG_TOP_PARAMS =
else ifeq ($(CTM_UNIT),host)
export DESIGN_NAME = ctm_host
export DESIGN_NICKNAME = ctm_$(CTM_SIZE)_host
export VERILOG_TOP_PARAMS =
else ifeq ($(CTM_UNIT),gate)
export DESIGN_NAME = ctm_top_pin
export DESIGN_NICKNAME = ctm_gate_b2h3
export VERILOG_TOP_PARAMS = NUM_BRANCHES 2 HOPS 3
else
$(error CTM_UNIT must be empty, endpoint, fabric, root, gate or a unit of make pnr)
endif

# Add the host's own files, and the register file macros behind the reader's 4 KB buffer
ifeq ($(CTM_UNIT),host)
export VERILOG_FILES += $(shell sed -n 's|^$${CTM_ROOT}\(/rtl/host/.*\)|$(CTM_ROOT)\1|p' \
  $(CTM_ROOT)/rtl/ctm_top_mem.f)
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
endif

# Keep every module when CTM_PARTS is set, so the parts of a unit can be counted. Timing uses the
# flat netlist, because only there can ABC buffer nets that cross module boundaries.
ifneq ($(CTM_PARTS),)
export DESIGN_NICKNAME := $(DESIGN_NICKNAME)_parts
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 0
endif

export SDC_FILE = $(CTM_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.55

# Give the sequencer more routing room, because its detailed route did not finish at 45 %
ifeq ($(CTM_UNIT),sequencer)
export CORE_UTILIZATION = 35
endif
export HOLD_SLACK_MARGIN = 10
