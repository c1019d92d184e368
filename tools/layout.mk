# Options of laypnr in the layout flow, included by syn/config.mk.

# clock tree of the large units
# -max_skew is an option of laypnr's clock_tree_synthesis. A limit of 30 ps
# took the latest latency of mt_cnu from 512 to 391 ps and that of mt_sbuf
# from 787 to 648 ps on the same placement.
ifneq ($(filter $(PNR_UNIT),$(PNR_LARGE_UNITS)),)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -max_skew 30
endif

# timing repair of mt_cnu after detailed routing
ifeq ($(PNR_UNIT),mt_cnu)
export POST_DETAIL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))../tools/mt_cnu_routed_repair.tcl
endif

# timing repair of mt_shf after detailed routing, after its via blockage is
# removed
ifeq ($(PNR_UNIT),mt_shf)
export POST_DETAIL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))../tools/mt_shf_routed_repair.tcl
endif

# timing repair of mt_sbuf after detailed routing
ifeq ($(PNR_UNIT),mt_sbuf)
export POST_DETAIL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))../tools/mt_sbuf_routed_repair.tcl
endif
