// Lint waivers for Verilator
`verilator_config

// pb_lru stays a top of its own until the streamed value buffer instantiates it, so lint checks every top in the list.
lint_off -rule MULTITOP

// The package serves every unit and both builds, so no one build or cell uses all of its parameters.
lint_off -rule UNUSEDPARAM -file "rtl/pb_pkg.sv"

// The address field functions take a whole line address and return one field of it.
lint_off -rule UNUSEDSIGNAL -file "rtl/pb_pkg.sv" -match "*function variable*"
