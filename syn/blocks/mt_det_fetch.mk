# The fetch unit is mostly wiring from the sample buffer to the 16 engines, and
# its ports outnumber what the edge of a 40% die can take. Its pins take the
# next layer pair as well, and the die is sized for them.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export CORE_UTILIZATION = 20
