+incdir+rtl/common
rtl/common/pmc_pkg.sv
rtl/common/pmc_ram_sp.sv
rtl/tsn/pmc_tsn_cal.sv
rtl/tsn/pmc_tsn_filter.sv
rtl/tsn/pmc_tsn_domain_max.sv
rtl/tsn/pmc_tsn_period.sv
rtl/tsn/pmc_tsn.sv
