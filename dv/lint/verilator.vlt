// Lint waivers for Verilator
`verilator_config

// There is no single top until pb_l2_top exists, so every cell in the file list is linted as its own top.
lint_off -rule MULTITOP

// The package serves every unit and both builds, so no one build or cell uses all of its parameters.
lint_off -rule UNUSEDPARAM -file "rtl/pb_pkg.sv"

// The address field functions take a whole line address and return one field of it.
lint_off -rule UNUSEDSIGNAL -file "rtl/pb_pkg.sv" -match "*function variable*"
