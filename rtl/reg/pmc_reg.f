+incdir+rtl/common
rtl/common/pmc_pkg.sv
rtl/common/pmc_reg_pkg.sv
rtl/sbx/pmc_sbx_pkg.sv
rtl/reg/pmc_reg_map_pkg.sv
rtl/reg/pmc_reg_decode.sv
rtl/reg/pmc_reg_cfg.sv
rtl/reg/pmc_reg_global.sv
rtl/reg/pmc_reg_status.sv
rtl/reg/pmc_reg_sbx.sv
rtl/reg/pmc_reg.sv
