[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 110

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DFORMAL -I rtl/common rtl/common/pmc_pkg.sv rtl/bud/pmc_bud.sv dv/formal/bud_grants/bud_grants_harness.sv --top bud_grants_harness
prep -top bud_grants_harness
async2sync

[files]
rtl/common/pmc_assert.svh ../../../rtl/common/pmc_assert.svh
rtl/common/pmc_pkg.sv ../../../rtl/common/pmc_pkg.sv
rtl/bud/pmc_bud.sv ../../../rtl/bud/pmc_bud.sv
dv/formal/bud_grants/bud_grants_harness.sv bud_grants_harness.sv
