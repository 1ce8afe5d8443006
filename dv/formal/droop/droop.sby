[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 24

[engines]
abc bmc3

[script]
read_slang -D FORMAL -I . pmc_pkg.sv pmc_reg_pkg.sv pmc_cpm_pkg.sv pmc_cpm_min.sv pmc_cpm.sv pmc_drp_cluster.sv pmc_drp.sv droop_formal.sv --top droop_formal
prep -top droop_formal

[files]
../../../rtl/common/pmc_assert.svh
../../../rtl/common/pmc_pkg.sv
../../../rtl/common/pmc_reg_pkg.sv
../../../rtl/cpm/pmc_cpm_pkg.sv
../../../rtl/cpm/pmc_cpm_min.sv
../../../rtl/cpm/pmc_cpm.sv
../../../rtl/drp/pmc_drp_cluster.sv
../../../rtl/drp/pmc_drp.sv
droop_formal.sv
