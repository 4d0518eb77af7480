// Coverage exclusions of the instrumented test builds (Verilator configuration file).
// Only the RTL counts toward line and branch coverage; the cover properties of the bound
// checkers are user points and stay on.
`verilator_config

// Test code: benches, models, checkers and Verilator's own std package.
coverage_off -file "dv/*"
coverage_off -file "*verilated_std.sv"

// RTL exclusions: each with its reason, one coverage_off line per range.
