`verilator_config

// the pick of each port is read only by the bound checkers
lint_off -rule UNUSEDSIGNAL -file "*slb_sch_top.v" -match "Signal is not used: 'port_pick_*'"
