+incdir+rtl/common
rtl/common/pmc_pkg.sv
rtl/common/pmc_reg_pkg.sv
rtl/common/pmc_ram_sp.sv
rtl/pwe/pmc_pwe_pkg.sv
rtl/pwe/pmc_pwe_volt_pkg.sv
rtl/seq/pmc_seq_vid_pkg.sv
rtl/pwe/pmc_pwe_mul.sv
rtl/pwe/pmc_pwe_recip.sv
rtl/pwe/pmc_pwe_point.sv
rtl/pwe/pmc_pwe_charge.sv
rtl/pwe/pmc_pwe_timer.sv
rtl/pwe/pmc_pwe_mac.sv
rtl/pwe/pmc_pwe_coef.sv
rtl/pwe/pmc_pwe_energy.sv
rtl/pwe/pmc_pwe_leak.sv
rtl/pwe/pmc_pwe_pass.sv
rtl/pwe/pmc_pwe.sv
