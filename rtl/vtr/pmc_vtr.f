+incdir+rtl/common
rtl/common/pmc_pkg.sv
rtl/common/pmc_reg_pkg.sv
rtl/vtr/pmc_vtr_cluster.sv
rtl/vtr/pmc_vtr.sv
