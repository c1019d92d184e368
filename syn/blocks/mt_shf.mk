# clock tree and hold repair of the large units
PNR_LARGE_UNITS += mt_shf

export MACRO_PLACE_HALO = 6 6

# Hold repair before routing keeps 20 ps in hand. With none, two port inputs
# to the posterior RAMs missed hold at the fast corner by up to 11 ps once
# routed.
export HOLD_SLACK_MARGIN = 20

# The macros are fenced 25 um inside the die edge, which is about 370 um at
# the default utilization. Every RAM has its pins on its left side, and a
# column of them placed against the left edge left a 6 um strip for some
# 7,700 nets of ports and macro pins, where global routing failed.
export RTLMP_FENCE_LX = 25
export RTLMP_FENCE_LY = 25
export RTLMP_FENCE_UX = 345
export RTLMP_FENCE_UY = 345

# register-file pins entered on M4 from outside the macro
export PRE_DETAIL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))mt_shf_regfile_vias.tcl
export POST_DETAIL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))mt_shf_regfile_vias_clear.tcl
