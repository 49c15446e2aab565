// ============================================================================
// tb_waivers.vlt : lint waivers for testbench code
// ============================================================================
`verilator_config

// Scoreboards update their counters with blocking assignments at the clock
lint_off -rule BLKSEQ -file "dv/*"

// Testbenches sample the asynchronous reset at the clock edge
lint_off -rule SYNCASYNCNET -file "dv/*"

// Random delays in stimulus are never zero, but cannot be proved so
lint_off -rule ZERODLY -file "dv/*"

// Reference functions take 32-bit arguments and use only the field's bits
lint_off -rule UNUSEDSIGNAL -file "dv/*"

// Reference arithmetic in testbenches mixes int with field widths on purpose
lint_off -rule WIDTHEXPAND -file "dv/*"
lint_off -rule WIDTHTRUNC -file "dv/*"

// Testbench locals with initial values are per call only where marked
lint_off -rule IMPLICITSTATIC -file "dv/*"

// Stimulus tasks and responders in one testbench share its request signals
lint_off -rule MULTIDRIVEN -file "dv/*"
lint_off -rule MULTIDRIVENPROC -file "dv/*"
