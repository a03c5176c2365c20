# Layout configuration, or one unit of the full-size build when CTM_UNIT is set

export PLATFORM = asap7

export CTM_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(shell sed -e '/^-f/d' -e '/^+incdir/d' -e 's|$${CTM_ROOT}|$(CTM_ROOT)|' \
  $(CTM_ROOT)/rtl/pkg.f $(CTM_ROOT)/rtl/prim.f $(CTM_ROOT)/rtl/units.f)
export VERILOG_INCLUDE_DIRS = $(CTM_ROOT)/rtl/pkg
export VERILOG_DEFINES = -D CTM_ASAP7

# Select the top and its size
CTM_UNIT ?=
ifeq ($(CTM_UNIT),)
export DESIGN_NAME = ctm_top_pin
export DESIGN_NICKNAME = ctm_top_pin_b1h8
export VERILOG_TOP_PARAMS = NUM_BRANCHES 1 HOPS 8
else ifeq ($(CTM_UNIT),endpoint)
export DESIGN_NAME = ctm_endpoint
export DESIGN_NICKNAME = ctm_full_endpoint
export VERILOG_TOP_PARAMS = EP_ID 135 CHANS 16 BRANCHES 8 BRANCH_HOPS 17
else ifeq ($(CTM_UNIT),fabric)
export DESIGN_NAME = ctm_fabric
export DESIGN_NICKNAME = ctm_full_fabric
export VERILOG_TOP_PARAMS = NUM_BRANCHES 8 HOPS 17
else ifeq ($(CTM_UNIT),root)
export DESIGN_NAME = ctm_top_pin
export DESIGN_NICKNAME = ctm_full_root
export VERILOG_TOP_PARAMS = NUM_BRANCHES 8 HOPS 17
export SYNTH_BLACKBOXES = ctm_endpoint ctm_fabric
else
$(error CTM_UNIT must be empty, endpoint, fabric or root)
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
export HOLD_SLACK_MARGIN = 10
