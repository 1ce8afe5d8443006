+incdir+rtl/common
rtl/common/pmc_pkg.sv
rtl/bud/pmc_bud.sv
