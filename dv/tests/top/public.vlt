`verilator_config

// cocotb drives and reads the ports of the top
public_flat_rw -module "mt_top" -var "*"

// decoder layer counters of each code for the cycles-per-iteration figures
public_flat_rd -module "mt_lseq" -var "perf_layer_cycles_q"
public_flat_rd -module "mt_lseq" -var "perf_layers_q"
public_flat_rd -module "mt_lseq" -var "perf_layer_cycles_b_q"
public_flat_rd -module "mt_lseq" -var "perf_layers_b_q"

// counters, written by the wrap test
public_flat_rw -module "mt_reg_rec" -var "counter_q"

// engine clock gates, for the gated share and the gate checks
public_flat_rd -module "mt_det" -var "engine_clock_en"
public_flat_rd -module "mt_det" -var "detector_idle"
public_flat_rd -module "mt_det" -var "engine_empty"
