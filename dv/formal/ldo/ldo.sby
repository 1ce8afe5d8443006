[tasks]
prove
reach

[options]
prove: mode prove
# the boost reads hints four cycles back, so the induction needs more steps
prove: depth 8
reach: mode cover
reach: depth 20

[engines]
prove: smtbmc yices
reach: smtbmc yices

[script]
read_slang -D FORMAL -I . pmc_pkg.sv pmc_ldo_core.sv pmc_ldo_cluster.sv pmc_ldo.sv ldo_proof.sv --top ldo_proof
prep -top ldo_proof

[files]
../../../rtl/common/pmc_assert.svh
../../../rtl/common/pmc_pkg.sv
../../../rtl/ldo/pmc_ldo_core.sv
../../../rtl/ldo/pmc_ldo_cluster.sv
../../../rtl/ldo/pmc_ldo.sv
ldo_proof.sv
