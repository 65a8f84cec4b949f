// Lint waivers for Verilator
`verilator_config

// The package serves every unit and both builds, so no one build or cell uses all of its parameters.
lint_off -rule UNUSEDPARAM -file "rtl/pb_pkg.sv"

// The address field functions take a whole line address and return one field of it.
lint_off -rule UNUSEDSIGNAL -file "rtl/pb_pkg.sv" -match "*function variable*"

// The bank builds its candidate ops from whole requests, whose L1-I victim and stream start
// fields the queues use before the op is built.
lint_off -rule UNUSEDSIGNAL -file "rtl/bank/pb_bank_candidates.sv" -match "*function variable*'req'*"
