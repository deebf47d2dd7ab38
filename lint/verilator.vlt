// ============================================================================
// lint/verilator.vlt  Lint waivers of the Duplex and Array builds
// ============================================================================

`verilator_config

// ----------------------------------------------------------------------------
// Shared include files
// ----------------------------------------------------------------------------
// Every unit includes the whole set of block-wide localparams and reads only
// the ones it needs. The tool files these warnings under the including file,
// so the waiver goes by the HCE_ prefix that only the include files use.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'HCE_*"

// ----------------------------------------------------------------------------
// Reset synchronizer
// ----------------------------------------------------------------------------
// The second flop drives every asynchronous reset of the block and the first
// flop feeds it as data, which is the intended two-flop structure.
lint_off -rule SYNCASYNCNET -file "*hce_reset_sync.v"
