[tasks]
control
energy
reach

[options]
control: mode prove
energy: mode prove
# the induction spans a record from its pop to its write, seven cycles
energy: depth 10
reach: mode cover
reach: depth 16

[engines]
control: abc pdr
energy: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
control: read_slang --top pwe_coef_miter pmc_pkg.sv pmc_pwe_pkg.sv pmc_ram_sp.sv pmc_pwe_mac.sv pmc_pwe_coef.sv pmc_pwe_mac_mutant.sv pmc_pwe_coef_mutant.sv pwe_coef_miter.sv
~control: read_slang -D ENERGY --top pwe_coef_miter pmc_pkg.sv pmc_pwe_pkg.sv pmc_ram_sp.sv pmc_pwe_mac.sv pmc_pwe_coef.sv pmc_pwe_mac_mutant.sv pmc_pwe_coef_mutant.sv pwe_coef_miter.sv
prep -top pwe_coef_miter
# One free read port serves the RAM of both copies, and the energy tasks
# leave the lane products free (see the harness). Without -nomap the mutant's
# read flop stays on as a second driver.
cutpoint w:u_gold.u_ram.read_data_o
~control: cutpoint w:*.u_mac.product_q
cd pwe_coef_miter
connect -nomap -set u_gate.u_ram.read_data_o u_gold.u_ram.read_data_o
cd ..
opt_clean
check -assert

[files]
../../../rtl/common/pmc_assert.svh
../../../rtl/common/pmc_pkg.sv
../../../rtl/common/pmc_ram_sp.sv
../../../rtl/pwe/pmc_pwe_pkg.sv
../../../rtl/pwe/pmc_pwe_mac.sv
../../../rtl/pwe/pmc_pwe_coef.sv
../../../build/equiv/pwe-01/pmc_pwe_mac_mutant.sv
../../../build/equiv/pwe-01/pmc_pwe_coef_mutant.sv
pwe_coef_miter.sv
