-f rtl/vtr/pmc_vtr.f
