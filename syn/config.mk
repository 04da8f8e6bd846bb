# UNIT
# Every unit is laid out from this file. The caller sets LFE_UNIT (the unit's module) and
# LFE_NETLIST (its synthesized netlist).
LFE_SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NICKNAME = lfe
export DESIGN_NAME = $(LFE_UNIT)

export SYNTH_NETLIST_FILES = $(LFE_NETLIST)
export SDC_FILE = $(LFE_SYN_DIR)lfe_unit.sdc

# The FTQ's entry array stays in flops, because fetch, prefetch, repair and commit read it in
# the same cycle, so the flow's memory limit is raised to admit it.
export SYNTH_MEMORY_MAX_BITS = 32768

# MACROS
LFE_MACROS = fakeram7_256x256 fakeram7_256x34 fakeram7_64x256 fakeram_512x8
export ADDITIONAL_LEFS = $(foreach m,$(LFE_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(LFE_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# The units with macros are placed by hand, so that the named read paths stay short.
LFE_MACRO_TCL = $(wildcard $(LFE_SYN_DIR)floorplan/$(LFE_UNIT).tcl)
ifneq ($(LFE_MACRO_TCL),)
export MACRO_PLACEMENT_TCL = $(LFE_MACRO_TCL)
endif

# CORNERS
# Setup and hold are both signed off at WC and at BC. The fakeram Liberty files have one
# corner, so both corners take them.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
# The decoders, the fetch sequencer and next-PC select's glue (7,532 port bits) are bound by
# their pins rather than their cells, so they get a larger core. At 45 % the glue's port nets
# left cut-spacing violations along the core edge. Every unit places pins on every track for
# the same reason.
LFE_UTILIZATION_lfe_decode = 15
LFE_UTILIZATION_lfe_fseq = 30
LFE_UTILIZATION_lfe_npc_glue = 35
export CORE_UTILIZATION = $(or $(LFE_UTILIZATION_$(LFE_UNIT)),45)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export TNS_END_PERCENT = 100

# HOOKS
export PRE_CTS_TCL = $(LFE_SYN_DIR)reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(LFE_SYN_DIR)signoff.tcl

# A unit with a hold ECO runs it at the end of its route step, before fill and sign-off.
LFE_ECO_TCL = $(wildcard $(LFE_SYN_DIR)eco/$(LFE_UNIT)_hold.tcl)
ifneq ($(LFE_ECO_TCL),)
export POST_DETAIL_ROUTE_TCL = $(LFE_ECO_TCL)
endif
