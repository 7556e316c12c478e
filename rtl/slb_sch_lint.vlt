`verilator_config

// the pick of the clock leaves each port for the bound checkers alone
lint_off -rule UNUSEDSIGNAL -file "*slb_sch_top.v" -match "Signal is not used: 'port_pick_*'"
