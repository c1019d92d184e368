# The Makefile gives the unit as PNR_UNIT and its synthesized netlist as
# PNR_NETLIST.
export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)

include $(dir $(DESIGN_CONFIG))macros.mk

export VERILOG_FILES = $(PNR_NETLIST)
export SDC_FILE = $(dir $(DESIGN_CONFIG))constraints.sdc

# memory macros
export ADDITIONAL_LEFS = $(MACRO_LEFS)
export ADDITIONAL_LIBS = $(MACRO_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# The macros have one timing model, which both corners share.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Unit ports are wide buses, so pins take every track instead of every second.
# The decoder's datapath units and the sample buffer have over 8,000 pins, which
# also take the next layer pair, to avoid a die sized by its edge.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
ifneq ($(filter $(PNR_UNIT),mt_cnu mt_shf mt_lseq mt_sbuf),)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
endif

# Units that a parent places as abstracts get supply pins on M7, and write
# their LEF and Liberty views after sign-off. A parent reads those views from
# the layouts of its units under PNR_HOME and places them as macros.
include $(dir $(DESIGN_CONFIG))blocks.mk
ifneq ($(filter $(PNR_UNIT),$(PNR_MACRO_UNITS)),)
export PDN_TCL = $(dir $(DESIGN_CONFIG))pdn_unit.tcl
endif

# The clock gate of a gated unit is kept as synthesis left it, so that the
# tree starts below it and the routed netlist holds the same gate cell as the
# RTL. Its enable port goes to the sign-off.
export PRE_FLOORPLAN_TCL = $(dir $(DESIGN_CONFIG))clock_gate_keep.tcl
export PNR_CLOCK_ENABLE = $(PNR_CLOCK_ENABLE_$(PNR_UNIT))

ifneq ($(PNR_MACROS_$(PNR_UNIT)),)
PNR_UNIT_VIEWS := $(foreach unit,$(PNR_MACROS_$(PNR_UNIT)),$(PNR_HOME)/$(unit)/flow/results/$(PLATFORM)/$(unit)/base/$(unit))
export ADDITIONAL_LEFS += $(addsuffix .lef,$(PNR_UNIT_VIEWS))
export WC_LIB_FILES += $(addsuffix _WC.lib,$(PNR_UNIT_VIEWS))
export BC_LIB_FILES += $(addsuffix _BC.lib,$(PNR_UNIT_VIEWS))
export ADDITIONAL_GDS += $(addsuffix .gds,$(dir $(PNR_UNIT_VIEWS))6_final)
export PDN_TCL = $(dir $(DESIGN_CONFIG))pdn_parent.tcl
endif

# hold repair of the port inputs after the clock tree
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))cts_hold.tcl

# The large units hold every port input against a clock latency of several
# hundred picoseconds. Their tree is balanced to a tight skew, which also
# lowers the latest latency, and their hold repair may use the kit's delay
# cells.
PNR_LARGE_UNITS := mt_lseq

# Settings of one block, which may also join it to the large units, are kept in
# syn/blocks/<unit>.mk and override those above.
-include $(dir $(DESIGN_CONFIG))blocks/$(PNR_UNIT).mk

ifneq ($(filter $(PNR_UNIT),$(PNR_LARGE_UNITS)),)
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))cts_hold_delay.tcl
endif

# options of the router's own
include $(dir $(DESIGN_CONFIG))../tools/layout.mk
