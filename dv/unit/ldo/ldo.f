-f rtl/ldo/pmc_ldo.f
