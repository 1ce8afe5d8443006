+incdir+rtl/common
rtl/common/pmc_pkg.sv
rtl/common/pmc_reg_pkg.sv
rtl/reg/pmc_reg_map_pkg.sv
rtl/evt/pmc_evt_pkg.sv
rtl/pwe/pmc_pwe_pkg.sv
rtl/pwe/pmc_pwe_volt_pkg.sv
rtl/lim/pmc_lim_pkg.sv
rtl/seq/pmc_seq_pkg.sv
rtl/seq/pmc_seq_vid_pkg.sv
rtl/cpm/pmc_cpm_pkg.sv
rtl/sbx/pmc_sbx_pkg.sv
rtl/common/pmc_sync.sv
rtl/common/pmc_rst_sync.sv
rtl/common/pmc_fifo.sv
rtl/common/pmc_ram_sp.sv
rtl/reg/pmc_reg_decode.sv
rtl/reg/pmc_reg_cfg.sv
rtl/reg/pmc_reg_global.sv
rtl/reg/pmc_reg_status.sv
rtl/reg/pmc_reg_sbx.sv
rtl/reg/pmc_reg.sv
rtl/evt/pmc_evt.sv
rtl/pwe/pmc_pwe_mul.sv
rtl/pwe/pmc_pwe_recip.sv
rtl/pwe/pmc_pwe_point.sv
rtl/pwe/pmc_pwe_charge.sv
rtl/pwe/pmc_pwe_timer.sv
rtl/pwe/pmc_pwe_mac.sv
rtl/pwe/pmc_pwe_coef.sv
rtl/pwe/pmc_pwe_energy.sv
rtl/pwe/pmc_pwe_leak.sv
rtl/pwe/pmc_pwe_pass.sv
rtl/pwe/pmc_pwe.sv
rtl/tsn/pmc_tsn_cal.sv
rtl/tsn/pmc_tsn_filter.sv
rtl/tsn/pmc_tsn_domain_max.sv
rtl/tsn/pmc_tsn_period.sv
rtl/tsn/pmc_tsn.sv
rtl/lim/pmc_lim_ewma.sv
rtl/lim/pmc_lim_current.sv
rtl/lim/pmc_lim_pi.sv
rtl/lim/pmc_lim.sv
rtl/bud/pmc_bud.sv
rtl/seq/pmc_seq_store.sv
rtl/seq/pmc_seq_trim.sv
rtl/seq/pmc_seq_divider.sv
rtl/seq/pmc_seq_rail.sv
rtl/seq/pmc_seq_domain.sv
rtl/seq/pmc_seq_vsafe.sv
rtl/seq/pmc_seq.sv
rtl/acc/pmc_acc.sv
rtl/cpm/pmc_cpm_min.sv
rtl/cpm/pmc_cpm.sv
rtl/drp/pmc_drp_cluster.sv
rtl/drp/pmc_drp.sv
rtl/ddt/pmc_ddt_cluster.sv
rtl/ddt/pmc_ddt.sv
rtl/vtr/pmc_vtr_cluster.sv
rtl/vtr/pmc_vtr.sv
rtl/ldo/pmc_ldo_core.sv
rtl/ldo/pmc_ldo_cluster.sv
rtl/ldo/pmc_ldo.sv
rtl/sbx/pmc_sbx_link.sv
rtl/sbx/pmc_sbx_member.sv
rtl/sbx/pmc_sbx_coord.sv
rtl/sbx/pmc_sbx.sv
rtl/top/pmc_top.sv
