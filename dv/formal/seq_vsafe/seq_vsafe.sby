[tasks]
prove
prove_l0
reach
ldo
ldo_l0
ldo_reach

[options]
prove: mode prove
prove: depth 8
prove_l0: mode prove
prove_l0: depth 8
reach: mode cover
reach: depth 31
ldo: mode prove
ldo: depth 8
ldo_l0: mode prove
ldo_l0: depth 8
ldo_reach: mode cover
ldo_reach: depth 30

[engines]
# smtbmc writes a trace for each cover reached, which is far slower with
# bitwuzla, so only the proofs use it
prove: smtbmc bitwuzla
prove_l0: smtbmc bitwuzla
ldo: smtbmc bitwuzla
ldo_l0: smtbmc bitwuzla
reach: smtbmc yices
ldo_reach: smtbmc yices

[script]
prove: read_slang -D FORMAL -U SYNTHESIS --top seq_vsafe_harness pmc_pkg.sv seq_vsafe_ram.sv pmc_seq_pkg.sv pmc_seq_vid_pkg.sv pmc_seq_store.sv pmc_seq_trim.sv pmc_seq_divider.sv pmc_seq_rail.sv pmc_seq_domain.sv pmc_seq_vsafe.sv pmc_seq.sv seq_vsafe_harness.sv
reach: read_slang -D FORMAL -U SYNTHESIS --top seq_vsafe_harness pmc_pkg.sv seq_vsafe_ram.sv pmc_seq_pkg.sv pmc_seq_vid_pkg.sv pmc_seq_store.sv pmc_seq_trim.sv pmc_seq_divider.sv pmc_seq_rail.sv pmc_seq_domain.sv pmc_seq_vsafe.sv pmc_seq.sv seq_vsafe_harness.sv
prove_l0: read_slang -D FORMAL -D TRIM_LIMIT_ZERO -U SYNTHESIS --top seq_vsafe_harness pmc_pkg.sv seq_vsafe_ram.sv pmc_seq_pkg.sv pmc_seq_vid_pkg.sv pmc_seq_store.sv pmc_seq_trim.sv pmc_seq_divider.sv pmc_seq_rail.sv pmc_seq_domain.sv pmc_seq_vsafe.sv pmc_seq.sv seq_vsafe_harness.sv
ldo: read_slang -D FORMAL -D LDO_PROOF -U SYNTHESIS --top seq_vsafe_harness pmc_pkg.sv seq_vsafe_ram.sv pmc_seq_pkg.sv pmc_seq_vid_pkg.sv pmc_seq_store.sv pmc_seq_trim.sv pmc_seq_divider.sv pmc_seq_rail.sv pmc_seq_domain.sv pmc_seq_vsafe.sv pmc_seq.sv pmc_ldo_core.sv pmc_ldo_cluster.sv pmc_ldo.sv seq_vsafe_harness.sv
ldo_reach: read_slang -D FORMAL -D LDO_PROOF -U SYNTHESIS --top seq_vsafe_harness pmc_pkg.sv seq_vsafe_ram.sv pmc_seq_pkg.sv pmc_seq_vid_pkg.sv pmc_seq_store.sv pmc_seq_trim.sv pmc_seq_divider.sv pmc_seq_rail.sv pmc_seq_domain.sv pmc_seq_vsafe.sv pmc_seq.sv pmc_ldo_core.sv pmc_ldo_cluster.sv pmc_ldo.sv seq_vsafe_harness.sv
ldo_l0: read_slang -D FORMAL -D LDO_PROOF -D LDO_LIMIT_ZERO -D TRIM_LIMIT_ZERO -U SYNTHESIS --top seq_vsafe_harness pmc_pkg.sv seq_vsafe_ram.sv pmc_seq_pkg.sv pmc_seq_vid_pkg.sv pmc_seq_store.sv pmc_seq_trim.sv pmc_seq_divider.sv pmc_seq_rail.sv pmc_seq_domain.sv pmc_seq_vsafe.sv pmc_seq.sv pmc_ldo_core.sv pmc_ldo_cluster.sv pmc_ldo.sv seq_vsafe_harness.sv
prep -top seq_vsafe_harness
# proc_rom turns the bank and RAM lookups into ROMs, whose contents the
# induction would leave free; map them back to logic
memory_map -rom-only
async2sync

[files]
../../../rtl/common/pmc_assert.svh
../../../rtl/common/pmc_pkg.sv
../../../rtl/seq/pmc_seq_pkg.sv
../../../rtl/seq/pmc_seq_vid_pkg.sv
../../../rtl/seq/pmc_seq_store.sv
../../../rtl/seq/pmc_seq_trim.sv
../../../rtl/seq/pmc_seq_divider.sv
../../../rtl/seq/pmc_seq_rail.sv
../../../rtl/seq/pmc_seq_domain.sv
../../../rtl/seq/pmc_seq_vsafe.sv
../../../rtl/seq/pmc_seq.sv
../../../rtl/ldo/pmc_ldo_core.sv
../../../rtl/ldo/pmc_ldo_cluster.sv
../../../rtl/ldo/pmc_ldo.sv
seq_vsafe_ram.sv
seq_vsafe_harness.sv
