+incdir+rtl/common
rtl/common/pmc_pkg.sv
rtl/common/pmc_reg_pkg.sv
rtl/drp/pmc_drp_cluster.sv
rtl/drp/pmc_drp.sv
