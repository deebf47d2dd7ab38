// ============================================================================
// waivers.vlt  Warnings waived in the coverage builds
// ============================================================================

`verilator_config

// ----------------------------------------------------------------------------
// Testbenches and checkers
// ----------------------------------------------------------------------------
// The testbenches mix int, longint and narrow bus fields in arithmetic and
// rely on the implicit widening and truncation of the language. The RTL is
// held to the width rules by the lint target, so only files under dv/ are
// waived.
lint_off -rule WIDTHEXPAND -file "*dv/*"
lint_off -rule WIDTHTRUNC -file "*dv/*"

// The tap controller testbench clears its sequencer outputs from a reset
// process and drives them from the clock process, as an asynchronous reset
// would. The two processes never drive in the same time step.
lint_off -rule MULTIDRIVEN -file "dv/unit/tap_ctrl/tb_tap_ctrl.sv"

// The reset edges of the delay memory testbench are placed at least 50 ps
// after a clock edge, so no delay is ever zero.
lint_off -rule ZERODLY -file "dv/unit/delay_mem/tb_delay_mem.sv"

// The Farrow bank testbench clears its 18,432-bit block buses with '0,
// which Verilator counts as a replication past its limit.
lint_off -rule WIDTHCONCAT -file "dv/unit/farrow_bank/tb_farrow_bank.sv"
