`verilator_config
// Waivers for a unit linted alone, with the reason each is safe

// The unit uses few of the shared packages' constants, which the whole
// design's lint still checks.
lint_off -rule UNUSEDPARAM -file "*/rtl/*_pkg.sv"
