+incdir+rtl/common
rtl/common/pmc_pkg.sv
rtl/common/pmc_reg_pkg.sv
rtl/acc/pmc_acc.sv
