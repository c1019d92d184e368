`verilator_config

// cocotb drives and reads the ports of the top
public_flat_rw -module "mt_top" -var "*"
