-f rtl/sbx/pmc_sbx.f
dv/unit/sbx/pmc_sbx_tb.sv
