+incdir+rtl/common
rtl/common/pmc_pkg.sv
rtl/common/pmc_reg_pkg.sv
rtl/common/pmc_ram_sp.sv
rtl/seq/pmc_seq_pkg.sv
rtl/seq/pmc_seq_vid_pkg.sv
rtl/seq/pmc_seq_store.sv
rtl/seq/pmc_seq_trim.sv
rtl/seq/pmc_seq_divider.sv
rtl/seq/pmc_seq_rail.sv
rtl/seq/pmc_seq_domain.sv
rtl/seq/pmc_seq_vsafe.sv
rtl/seq/pmc_seq.sv
