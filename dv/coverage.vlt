`verilator_config

// Count lines and branches of the design only. Cover properties and covergroups
// in the checkers and the testbench still count as user coverage.
coverage_off -file "dv/*"
coverage_off -file "rtl/check/*"
coverage_off -file "rtl/models/*"
