-f rtl/pwe/pmc_pwe.f
rtl/common/pmc_fifo.sv
rtl/evt/pmc_evt_pkg.sv
rtl/evt/pmc_evt.sv
dv/unit/pwe/pmc_evt_pwe_tb.sv
