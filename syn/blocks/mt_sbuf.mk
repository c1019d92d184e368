# sample buffer
# The 204 macros take nine tenths of the area, so the die is sized by them.
# A denser core shortens every branch of the clock tree.
PNR_LARGE_UNITS += mt_sbuf
export CORE_UTILIZATION = 50

# clock pin at the centre of the die
export IO_CONSTRAINTS = $(dir $(DESIGN_CONFIG))mt_sbuf_clock_pin.tcl
