`verilator_config

// every module includes the whole constant set and reads only its own part
lint_off -rule UNUSEDPARAM -file "*slb_defs.vh" -match "*"

// credit returns are read by the egress credit unit, which is not built yet
lint_off -rule UNUSEDSIGNAL -file "*slb_top.v" -match "Signal is not used: 'crd_ret_*'"

// the mac control stream and the tick phase feed the pfc receive parser, which is not built yet
lint_off -rule UNUSEDSIGNAL -file "*slb_top.v" -match "Signal is not used: 'rx_t*'"
lint_off -rule UNUSEDSIGNAL -file "*slb_top.v" -match "Signal is not used: 'tick_phase'"
