[tasks]
prove
bmc
reach
reach_grant

[options]
prove: mode prove
# bounded, every property to 48 cycles from reset
bmc: mode bmc
bmc: depth 48
reach: mode cover
reach: depth 30
reach_grant: mode cover
reach_grant: depth 50

[engines]
prove: abc pdr
bmc: smtbmc --nopresat bitwuzla
reach: smtbmc yices
reach_grant: smtbmc yices

[script]
read_slang -D FORMAL -I . pmc_pkg.sv pmc_sbx_pkg.sv pmc_sbx_link.sv pmc_sbx_member.sv pmc_sbx_coord.sv pmc_sbx.sv sbx_proof.sv --top sbx_proof
prep -top sbx_proof
flatten
# T, reset age and the period, lease and retransmit registers are driven by
# the harness, and the receive CRC compares are taken as passing
cutpoint w:u_coordinator.time_q w:u_coordinator.age_q w:u_member.time_q w:u_member.age_q
cutpoint w:u_coordinator.period_q w:u_coordinator.lease_q w:u_coordinator.retry_q
cutpoint w:u_member.period_q w:u_member.lease_q w:u_member.retry_q
cutpoint w:u_coordinator.u_link.crc_ok w:u_member.u_link.crc_ok
# the units' own assertions are left to the unit bench
chformal -remove c:u_coordinator.* c:u_member.*
# PDR closes the floor property only, the bmc task holds the rest
prove: chformal -remove c:ceilings_within_board c:g_order*
reach: chformal -remove c:member_grant
reach_grant: chformal -remove c:member_new_epoch
opt_clean
async2sync

[files]
../../../rtl/common/pmc_assert.svh
../../../rtl/common/pmc_pkg.sv
../../../rtl/sbx/pmc_sbx_pkg.sv
../../../rtl/sbx/pmc_sbx_link.sv
../../../rtl/sbx/pmc_sbx_member.sv
../../../rtl/sbx/pmc_sbx_coord.sv
../../../rtl/sbx/pmc_sbx.sv
sbx_proof.sv
