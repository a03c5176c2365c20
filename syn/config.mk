# Layout configuration: one branch of eight endpoints with the root

export PLATFORM = asap7
export DESIGN_NAME = ctm_top_pin
export DESIGN_NICKNAME = ctm_top_pin_b1h8

export CTM_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(shell sed -e '/^-f/d' -e '/^+incdir/d' -e 's|$${CTM_ROOT}|$(CTM_ROOT)|' \
  $(CTM_ROOT)/rtl/pkg.f $(CTM_ROOT)/rtl/prim.f $(CTM_ROOT)/rtl/units.f)
export VERILOG_INCLUDE_DIRS = $(CTM_ROOT)/rtl/pkg
export VERILOG_DEFINES = -D CTM_ASAP7
export VERILOG_TOP_PARAMS = NUM_BRANCHES 1 HOPS 8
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
