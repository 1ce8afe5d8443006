+incdir+rtl/common
rtl/common/pmc_pkg.sv
rtl/common/pmc_reg_pkg.sv
rtl/cpm/pmc_cpm_pkg.sv
rtl/cpm/pmc_cpm_min.sv
rtl/cpm/pmc_cpm.sv
