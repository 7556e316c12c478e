`verilator_config

// every module includes the whole constant set and reads only its own part
lint_off -rule UNUSEDPARAM -file "*slb_defs.vh" -match "*"

// the egress width include serves both egress units, and each reads only its own part
lint_off -rule UNUSEDPARAM -file "*slb_egr_sums.vh" -match "*"

// egress credit sums are formed at one common width, and narrower results keep their low bits
lint_off -rule UNUSEDSIGNAL -file "*slb_egr_queue.v" -match "Bits of signal are not used: '*_sum*'"
