`verilator_config
// Waivers for the lint target, each with its reason

// The package holds the parameters of every unit and of both builds, and one build uses a subset
lint_off -rule UNUSEDPARAM -file "*rtl/sph_pkg.sv"

// Ready outputs are gated by rst_ni so that no port accepts a transfer during reset, and the
// checkers' disable iff reads the reset too, so rst_ni also reaches logic as data
lint_off -rule SYNCASYNCNET -file "*rtl/sph_vpu.sv" -match "*rst_ni*"

// The row writer places a returned line by the fields of its metadata that give rows and halves,
// and the read port uses the rest
lint_off -rule UNUSEDSIGNAL -file "*rtl/sph_lsq_rdrow.sv" -match "*meta_i*"
