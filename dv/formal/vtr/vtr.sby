[tasks]
decisions
trim
backoff
reach

[options]
decisions: mode prove
trim: mode prove
backoff: mode prove
reach: mode cover
reach: depth 24

[engines]
decisions: abc pdr
trim: abc pdr
backoff: abc pdr
reach: smtbmc yices

[script]
decisions: read_slang -D FORMAL -I . pmc_pkg.sv pmc_reg_pkg.sv pmc_vtr_cluster.sv pmc_vtr.sv vtr_decisions.sv --top vtr_decisions
decisions: prep -top vtr_decisions
trim: read_slang -D FORMAL -I . pmc_pkg.sv pmc_reg_pkg.sv pmc_vtr_cluster.sv pmc_vtr.sv pmc_seq_trim.sv vtr_trim.sv --top vtr_trim
trim: prep -top vtr_trim
backoff: read_slang -D FORMAL -I . pmc_pkg.sv pmc_reg_pkg.sv pmc_vtr_cluster.sv pmc_vtr.sv pmc_seq_trim.sv vtr_trim.sv --top vtr_trim -G RailAtWanted=1
backoff: prep -top vtr_trim
reach: read_slang -D FORMAL -I . pmc_pkg.sv pmc_reg_pkg.sv pmc_vtr_cluster.sv pmc_vtr.sv pmc_seq_trim.sv vtr_trim.sv --top vtr_trim -G RailAtWanted=1
reach: prep -top vtr_trim

[files]
../../../rtl/common/pmc_assert.svh
../../../rtl/common/pmc_pkg.sv
../../../rtl/common/pmc_reg_pkg.sv
../../../rtl/vtr/pmc_vtr_cluster.sv
../../../rtl/vtr/pmc_vtr.sv
../../../rtl/seq/pmc_seq_trim.sv
vtr_decisions.sv
vtr_trim.sv
