[tasks]
compare
monitors
response
path

[options]
compare: mode bmc
compare: depth 1
monitors: mode prove
monitors: depth 2
response: mode bmc
response: depth 24
path: mode prove

[engines]
compare: smtbmc yices
monitors: smtbmc yices
# bitwuzla decides the 24 response steps in far less time than yices
response: smtbmc bitwuzla
path: abc pdr

[script]
compare: read_slang -D FORMAL -I . pmc_pkg.sv pmc_cpm_pkg.sv droop_compare.sv --top droop_compare
compare: prep -top droop_compare
monitors: read_slang -D FORMAL -I . pmc_pkg.sv pmc_reg_pkg.sv pmc_cpm_pkg.sv pmc_cpm_min.sv pmc_cpm.sv droop_formal.sv --top droop_formal
monitors: prep -top droop_formal
response: read_slang -D FORMAL -I . pmc_pkg.sv pmc_reg_pkg.sv pmc_drp_cluster.sv pmc_drp.sv droop_response.sv --top droop_response
response: prep -top droop_response
path: read_slang -D FORMAL -I . pmc_pkg.sv pmc_reg_pkg.sv pmc_cpm_pkg.sv pmc_cpm_min.sv pmc_cpm.sv pmc_drp_cluster.sv pmc_drp.sv droop_path.sv --top droop_path
path: prep -top droop_path

[files]
../../../rtl/common/pmc_assert.svh
../../../rtl/common/pmc_pkg.sv
../../../rtl/common/pmc_reg_pkg.sv
../../../rtl/cpm/pmc_cpm_pkg.sv
../../../rtl/cpm/pmc_cpm_min.sv
../../../rtl/cpm/pmc_cpm.sv
../../../rtl/drp/pmc_drp_cluster.sv
../../../rtl/drp/pmc_drp.sv
droop_compare.sv
droop_formal.sv
droop_path.sv
droop_response.sv
