`verilator_config

// every module includes the whole constant set and reads only its own part
lint_off -rule UNUSEDPARAM -file "*slb_defs.vh" -match "*"

// the bodies of the pfc receive parser and the egress credit unit are not written yet
lint_off -rule UNUSEDSIGNAL -file "*slb_pfcrx.v" -match "*"
lint_off -rule UNUSEDSIGNAL -file "*slb_egr.v" -match "*"
