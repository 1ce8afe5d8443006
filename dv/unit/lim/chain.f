-f rtl/lim/pmc_lim.f
rtl/bud/pmc_bud.sv
dv/unit/lim/pmc_lim_chain_tb.sv
