// =============================================================================
// rtl/lint/verilator.vlt : Verilator lint waivers
// =============================================================================

`verilator_config

// ---- SYNCASYNCNET on the reset ------------------------------------------------

// The assertion macros sample rst_ni in disable iff, and the reset
// synchronizer checks rst_ni in a clocked property. Verilator counts both as
// synchronous uses of an asynchronous reset. The waiver covers only nets named
// rst_n*, which house style keeps for the active-low asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*" -match "*flopped as both synchronous and async: 'rst_n*"

// At the top level the synchronized reset is the output flop of the reset
// synchronizer, so the same net carries that flop's name.
lint_off -rule SYNCASYNCNET -file "*" -match "*flopped as both synchronous and async: '*u_rst_sync.sync_q'"

// ---- UNUSEDPARAM in packages ------------------------------------------------

// Packages carry the constants of the whole design and of the register map.
// A unit build uses only some of them, so unused constants are expected there.
// Module parameters and localparams are still checked.
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
