`verilator_config
// Lint waivers, each under its reason

// The package holds the constants of every unit and every build, and a build
// that leaves a feature out reads only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/gtm_pkg.sv"

// The bank of a cell is the low bits of its number, so cell_bank takes the
// whole number and reads only those bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/gtm_pkg.sv" -match "*'cell_num'*"

// The multiplier checks its operands, so the bits of the shifted product
// above OUT_W, which never hold a one, are read by nothing.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/gtm_mul_pipe.sv" -match "*'shifted'*"
