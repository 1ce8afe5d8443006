+incdir+rtl/common
rtl/common/pmc_pkg.sv
rtl/ldo/pmc_ldo_core.sv
rtl/ldo/pmc_ldo_cluster.sv
rtl/ldo/pmc_ldo.sv
