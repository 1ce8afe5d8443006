+incdir+rtl/common
rtl/common/pmc_pkg.sv
rtl/sbx/pmc_sbx_pkg.sv
rtl/sbx/pmc_sbx_link.sv
rtl/sbx/pmc_sbx_member.sv
rtl/sbx/pmc_sbx_coord.sv
rtl/sbx/pmc_sbx.sv
