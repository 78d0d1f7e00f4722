`verilator_config
// Waivers for the lint target, each with its reason
// The checkers' disable iff reads the asynchronous reset as data
lint_off -rule SYNCASYNCNET -file "*rtl/check/*"
