`verilator_config

// every module includes the whole constant set and reads only its own part
lint_off -rule UNUSEDPARAM -file "*slb_defs.vh" -match "*"

// egress credit sums are formed at one common width, and narrower results keep their low bits
lint_off -rule UNUSEDSIGNAL -file "*slb_egr.v" -match "Bits of signal are not used: '*_sum*'"
lint_off -rule UNUSEDSIGNAL -file "*slb_egr_queue.v" -match "Bits of signal are not used: '*_sum*'"

// the body of the pfc receive parser is not written yet
lint_off -rule UNUSEDSIGNAL -file "*slb_pfcrx.v" -match "*"

// statistics and the receive, credit and watchdog registers are not written yet
lint_off -rule UNUSEDSIGNAL -file "*slb_csr.v" -match "Signal is not used: 'adm_req_*'"
lint_off -rule UNUSEDSIGNAL -file "*slb_csr.v" -match "Signal is not used: 'adm_rsp_*'"
lint_off -rule UNUSEDSIGNAL -file "*slb_csr.v" -match "Signal is not used: 'rel_req_*'"
lint_off -rule UNUSEDSIGNAL -file "*slb_csr.v" -match "Signal is not used: 'rel_rsp_ce'"
lint_off -rule UNUSEDSIGNAL -file "*slb_csr.v" -match "Signal is not used: 'pfc_req_*'"
lint_off -rule UNUSEDSIGNAL -file "*slb_csr.v" -match "Signal is not used: 'pfcrx_*'"
lint_off -rule UNUSEDSIGNAL -file "*slb_csr.v" -match "Signal is not used: 'egr_*'"
