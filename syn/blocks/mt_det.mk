# The detector places its 16 engines as abstracts, each kept 10 um from the
# next so that the engines' shared inputs and their LLR outputs have room.
export MACRO_PLACE_HALO = 10 10
