`verilator_config

// only the ports, as every net of the flat netlist made public adds to the build
public_flat_rw -module "mt_top" -var "clk"
public_flat_rw -module "mt_top" -var "rst_n"
public_flat_rw -module "mt_top" -var "paddr"
public_flat_rw -module "mt_top" -var "psel"
public_flat_rw -module "mt_top" -var "penable"
public_flat_rw -module "mt_top" -var "pwrite"
public_flat_rw -module "mt_top" -var "pwdata"
public_flat_rw -module "mt_top" -var "pstrb"
public_flat_rw -module "mt_top" -var "pprot"
public_flat_rw -module "mt_top" -var "prdata"
public_flat_rw -module "mt_top" -var "pready"
public_flat_rw -module "mt_top" -var "pslverr"
public_flat_rw -module "mt_top" -var "irq"
public_flat_rw -module "mt_top" -var "s_axis_tvalid"
public_flat_rw -module "mt_top" -var "s_axis_tready"
public_flat_rw -module "mt_top" -var "s_axis_tdata"
public_flat_rw -module "mt_top" -var "s_axis_tuser"
public_flat_rw -module "mt_top" -var "s_axis_tid"
public_flat_rw -module "mt_top" -var "s_axis_tlast"
public_flat_rw -module "mt_top" -var "m_axis_tvalid"
public_flat_rw -module "mt_top" -var "m_axis_tready"
public_flat_rw -module "mt_top" -var "m_axis_tdata"
public_flat_rw -module "mt_top" -var "m_axis_tkeep"
public_flat_rw -module "mt_top" -var "m_axis_tlast"
public_flat_rw -module "mt_top" -var "m_axis_tuser"
public_flat_rw -module "mt_top" -var "s_axis_enc_tvalid"
public_flat_rw -module "mt_top" -var "s_axis_enc_tready"
public_flat_rw -module "mt_top" -var "s_axis_enc_tdata"
public_flat_rw -module "mt_top" -var "s_axis_enc_tkeep"
public_flat_rw -module "mt_top" -var "s_axis_enc_tlast"
public_flat_rw -module "mt_top" -var "m_axis_enc_tvalid"
public_flat_rw -module "mt_top" -var "m_axis_enc_tready"
public_flat_rw -module "mt_top" -var "m_axis_enc_tdata"
public_flat_rw -module "mt_top" -var "m_axis_enc_tkeep"
public_flat_rw -module "mt_top" -var "m_axis_enc_tlast"
