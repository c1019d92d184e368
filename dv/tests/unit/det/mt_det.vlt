`verilator_config

// one model of each repeated block keeps the build short
no_inline -module "mt_det_engine"
no_inline -module "mt_det_bm"
no_inline -module "mt_det_distance"
no_inline -module "mt_det_acs"
no_inline -module "mt_det_llr"
