`verilator_config
// Lint waivers for the whole design, each with the reason it is safe

// The synchronizer's last flop is the released reset, which every other flop
// takes asynchronously. That is the purpose of the wrapper, not a mix-up.
lint_off -rule SYNCASYNCNET -file "*/rtl/tdr_rst_sync.sv"
