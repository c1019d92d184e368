# The decoder places its four units as abstracts, and its own logic is one OR
# of two stops. Some thousands of nets run between the units, so each unit
# keeps a 10 um channel around it.
export MACRO_PLACE_HALO = 10 10
