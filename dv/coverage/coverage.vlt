// Coverage settings of the instrumented models
`verilator_config

// Count lines and branches of the RTL alone. The cover points in this folder are user
// coverage, which this leaves on.
coverage_off -file "dv/*"
