+incdir+rtl/common
rtl/common/pmc_pkg.sv
rtl/common/pmc_reg_pkg.sv
rtl/common/pmc_fifo.sv
rtl/evt/pmc_evt_pkg.sv
rtl/evt/pmc_evt.sv
