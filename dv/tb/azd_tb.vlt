`verilator_config

// each side's adapter stays a class of its own, so its code is generated and compiled once
no_inline -module "azd_d2d_top"
no_inline -module "azd_c2c_top"
