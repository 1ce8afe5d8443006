[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang --top cpm_min_miter pmc_pkg.sv pmc_cpm_pkg.sv pmc_cpm_min.sv pmc_cpm_min_mutant.sv cpm_min_miter.sv
prep -top cpm_min_miter

[files]
../../../rtl/common/pmc_assert.svh
../../../rtl/common/pmc_pkg.sv
../../../rtl/cpm/pmc_cpm_pkg.sv
../../../rtl/cpm/pmc_cpm_min.sv
../../../build/equiv/cpm-03/pmc_cpm_min_mutant.sv
cpm_min_miter.sv
