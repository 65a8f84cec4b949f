// Lint waivers for Verilator
`verilator_config

// The package serves every unit and both builds, so no one build or cell uses all of its parameters.
lint_off -rule UNUSEDPARAM -file "rtl/pb_pkg.sv"

// The address field functions take a whole line address and return one field of it.
lint_off -rule UNUSEDSIGNAL -file "rtl/pb_pkg.sv" -match "*function variable*"
