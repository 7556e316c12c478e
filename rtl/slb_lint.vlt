`verilator_config

// every module includes the whole constant set and reads only its own part
lint_off -rule UNUSEDPARAM -file "*slb_defs.vh" -match "*"

// the body of the egress credit unit is not written yet
lint_off -rule UNUSEDSIGNAL -file "*slb_egr.v" -match "*"
