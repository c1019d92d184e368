# ASAP7 libraries for synthesis, timing and layout

ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR ?= $(ASAP7_DIR)/lib/NLDM

# memory macros that the RAM wrappers tile
MACRO_NAMES := fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x32 fakeram7_128x64 \
	fakeregfile_64x64 fakeregfile_128x64 fakeregfile_32x46
MACRO_LEFS := $(foreach m,$(MACRO_NAMES),$(ASAP7_DIR)/lef/$(m).lef)
MACRO_LIBS := $(foreach m,$(MACRO_NAMES),$(ASAP7_LIB_DIR)/$(m).lib)

# slow corner (WC) of the regular-Vt cells, as the flow's WC_NLDM_LIB_FILES
SLOW_CELL_LIBS := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
	INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
	SIMPLE_RVT_SS_nldm_211120.lib.gz)

# cells that the flow keeps out of the design
CELL_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# the integrated clock gate that the clock-gate wrapper places, barred above for
# everything else
CLOCK_GATE_CELL := ICGx1_ASAP7_75t_R
