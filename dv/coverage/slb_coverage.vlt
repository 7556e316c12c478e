`verilator_config

// count lines and branches of the design only
// The testbench and the bound checkers keep their cover properties and
// covergroups, which these rules leave in place.
coverage_off -file "dv/*"
