// Lint waivers of the register testbench
`verilator_config

// The saturation case forces the error count, which Verilator takes for a second driver.
lint_off -rule MULTIDRIVEN -file "*rtl/top/pb_regs_errlog.sv" -match "*count_r*"
