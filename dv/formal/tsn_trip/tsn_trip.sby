[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 8
reach: mode cover
reach: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top tsn_trip_check pmc_pkg.sv pmc_ram_sp.sv pmc_tsn_cal.sv pmc_tsn_filter.sv pmc_tsn_domain_max.sv pmc_tsn_period.sv pmc_tsn.sv tsn_trip_check.sv
prep -top tsn_trip_check

[files]
../../../rtl/common/pmc_assert.svh
../../../rtl/common/pmc_pkg.sv
../../../rtl/common/pmc_ram_sp.sv
../../../rtl/tsn/pmc_tsn_cal.sv
../../../rtl/tsn/pmc_tsn_filter.sv
../../../rtl/tsn/pmc_tsn_domain_max.sv
../../../rtl/tsn/pmc_tsn_period.sv
../../../rtl/tsn/pmc_tsn.sv
tsn_trip_check.sv
