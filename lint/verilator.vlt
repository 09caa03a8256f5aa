`verilator_config

// Sizes shared with the package
// The size parameters of the top and the units default to the package constants of the same
// name, so the reduced builds can override them. Hiding the package name is the intent.
lint_off -rule VARHIDDEN -file "*rtl/*.sv" -match "*: 'AXI_ID_W'"
lint_off -rule VARHIDDEN -file "*rtl/*.sv" -match "*: 'ARRAY_ROWS'"
lint_off -rule VARHIDDEN -file "*rtl/*.sv" -match "*: 'ARRAY_COLS'"
lint_off -rule VARHIDDEN -file "*rtl/*.sv" -match "*: 'KERNEL_SAMPLES'"
lint_off -rule VARHIDDEN -file "*rtl/*.sv" -match "*: 'KERNEL_LINES'"
lint_off -rule VARHIDDEN -file "*rtl/*.sv" -match "*: 'SEARCH_RAMS'"
lint_off -rule VARHIDDEN -file "*rtl/*.sv" -match "*: 'REF_RAMS'"

// Package constants
// The testbench and the proofs read the package too, so a constant that no RTL reads is not dead.
lint_off -rule UNUSEDPARAM -file "*rtl/pst_pkg.sv"

// Reset synchronizer
// The last flop of the chain is clocked and also drives the asynchronous resets of the logic,
// which is the point of a synchronizer.
lint_off -rule SYNCASYNCNET -file "*rtl/pst_reset_sync.sv"

// Beamformer package constants
// Each unit reads only its own part of the package, and the testbench reads all of it.
lint_off -rule UNUSEDPARAM -file "*rtl/pst_bf_pkg.sv"

// Beamformer sizes
// The beamformer units take the size parameters of pst_bf_pkg under the same names.
lint_off -rule VARHIDDEN -file "*rtl/pst_bf_*.sv" -match "*: 'ELEMENTS'"
lint_off -rule VARHIDDEN -file "*rtl/pst_bf_*.sv" -match "*: 'BAND_SAMPLES'"
lint_off -rule VARHIDDEN -file "*rtl/pst_bf_*.sv" -match "*: 'WINDOW_WORDS'"
lint_off -rule VARHIDDEN -file "*rtl/pst_bf_*.sv" -match "*: 'MAX_LINES'"
lint_off -rule VARHIDDEN -file "*rtl/pst_bf_*.sv" -match "*: 'MAX_SAMPLES'"
