+incdir+rtl/common
rtl/common/pmc_pkg.sv
rtl/common/pmc_sync.sv
rtl/lim/pmc_lim_pkg.sv
rtl/lim/pmc_lim_ewma.sv
rtl/lim/pmc_lim_current.sv
rtl/lim/pmc_lim_pi.sv
rtl/lim/pmc_lim.sv
