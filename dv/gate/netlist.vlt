// =============================================================================
// netlist.vlt : Verilator settings of the netlist simulation
// =============================================================================

`verilator_config

// ports of the top level only, for cocotb
public_flat_rw -module "pmc_top" -var "*"
