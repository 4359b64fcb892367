// =============================================================================
// lint.vlt : Verilator lint waivers, each with its reason
// =============================================================================

`verilator_config

// Macro simulation models are behavioral stand-ins for the ASAP7 macros
lint_off -rule DECLFILENAME -file "*dv/macros/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/macros/*"

// Assertion macros disable on the asynchronous reset, which Verilator reports
// as a reset net used synchronously
lint_off -rule SYNCASYNCNET

// Each pipe role leaves the other role's outputs open
lint_off -rule PINCONNECTEMPTY -file "*rtl/tnl_top.sv"

// Package constants sized for units that only some builds or proofs use
lint_off -rule UNUSEDPARAM -file "*rtl/tnl_pkg.sv"
