[options]

[gold]
read_verilog -defer -I @GOLD@/rtl @GOLD@/rtl/slb_rst_sync.v @GOLD@/rtl/slb_sync_cell.v @GOLD@/rtl/slb_prefix_add.v @GOLD@/rtl/slb_sch_csr.v @GOLD@/rtl/slb_sch_csr_read.v @GOLD@/rtl/slb_sch_csr_stat.v
read_verilog -defer -I @GOLD@/rtl @GOLD@/rtl/slb_sch_alloc.v @GOLD@/rtl/slb_sch_port.v @GOLD@/rtl/slb_sch_queue.v @GOLD@/rtl/slb_sch_shaper.v @GOLD@/rtl/slb_sch_top.v
hierarchy -top slb_sch_top -chparam NUM_PORTS 2 -chparam NUM_PRIOS 2
prep -top slb_sch_top
flatten
async2sync

[gate]
read_verilog -defer -I @GATE@/rtl @GATE@/rtl/slb_rst_sync.v @GATE@/rtl/slb_sync_cell.v @GATE@/rtl/slb_prefix_add.v @GATE@/rtl/slb_sch_csr.v @GATE@/rtl/slb_sch_csr_read.v @GATE@/rtl/slb_sch_csr_stat.v
read_verilog -defer -I @GATE@/rtl @GATE@/rtl/slb_sch_alloc.v @GATE@/rtl/slb_sch_port.v @GATE@/rtl/slb_sch_queue.v @GATE@/rtl/slb_sch_shaper.v @GATE@/rtl/slb_sch_top.v
hierarchy -top slb_sch_top -chparam NUM_PORTS 2 -chparam NUM_PRIOS 2
prep -top slb_sch_top
flatten
async2sync

# The fault loads 3 instead of 0 as the count of the candidate that a free
# port leaves invalid, so the count and its copies in the allocator and the
# top differ between the two. The candidate's valid, eligible and flush bits,
# free, issue, cancel and the allocator's walk do not differ, but stay
# unmatched so that the partition holds the count together with the bits that
# gate it. An invalid candidate has both gate bits low, so it demands no lane
# and its port is free at the next clock, and every use of the count reads
# the valid bit.
[match *]
gold-nomatch *port_cand_valid*
gold-nomatch *port_cand_pkts*
gold-nomatch *port_cand_elig*
gold-nomatch *port_cand_flush*
gold-nomatch *u_port.cand_valid
gold-nomatch *u_port.cand_pkts
gold-nomatch *u_port.cand_elig
gold-nomatch *u_port.cand_flush
gold-nomatch *cand_here
gold-nomatch *u_port.free
gold-nomatch *u_port.issue_pkts
gold-nomatch *u_port.issue_discard
gold-nomatch *u_port.cancel
gold-nomatch *u_alloc.cand_valid
gold-nomatch *u_alloc.cand_pkts
gold-nomatch *u_alloc.cand_elig
gold-nomatch *u_alloc.cand_flush
gold-nomatch *u_alloc.free
gold-nomatch *u_alloc.issue_pkts
gold-nomatch *u_alloc.issue_discard
gold-nomatch *u_alloc.cancel
gold-nomatch *alloc_free*
gold-nomatch *alloc_issue_pkts*
gold-nomatch *alloc_issue_discard*
gold-nomatch *alloc_cancel*
gold-nomatch *alloc_issuable*
gold-nomatch *alloc_two*
gold-nomatch *alloc_demand*
gold-nomatch *alloc_scan*
gold-nomatch *alloc_used*
gold-nomatch *alloc_last*
gold-nomatch *alloc_keeps*
gold-nomatch *alloc_ptr_vote*
gold-nomatch *alloc_ptr_next*
gold-nomatch *alloc_lane_hit*
gold-nomatch *g_walk*
gate-nomatch *port_cand_valid*
gate-nomatch *port_cand_pkts*
gate-nomatch *port_cand_elig*
gate-nomatch *port_cand_flush*
gate-nomatch *u_port.cand_valid
gate-nomatch *u_port.cand_pkts
gate-nomatch *u_port.cand_elig
gate-nomatch *u_port.cand_flush
gate-nomatch *cand_here
gate-nomatch *u_port.free
gate-nomatch *u_port.issue_pkts
gate-nomatch *u_port.issue_discard
gate-nomatch *u_port.cancel
gate-nomatch *u_alloc.cand_valid
gate-nomatch *u_alloc.cand_pkts
gate-nomatch *u_alloc.cand_elig
gate-nomatch *u_alloc.cand_flush
gate-nomatch *u_alloc.free
gate-nomatch *u_alloc.issue_pkts
gate-nomatch *u_alloc.issue_discard
gate-nomatch *u_alloc.cancel
gate-nomatch *alloc_free*
gate-nomatch *alloc_issue_pkts*
gate-nomatch *alloc_issue_discard*
gate-nomatch *alloc_cancel*
gate-nomatch *alloc_issuable*
gate-nomatch *alloc_two*
gate-nomatch *alloc_demand*
gate-nomatch *alloc_scan*
gate-nomatch *alloc_used*
gate-nomatch *alloc_last*
gate-nomatch *alloc_keeps*
gate-nomatch *alloc_ptr_vote*
gate-nomatch *alloc_ptr_next*
gate-nomatch *alloc_lane_hit*
gate-nomatch *g_walk*

# the walk's results and the port's queue updates are proved together, so the
# induction assumes all of them equal at once
[partition *]
merge *u_port.port_cand_tc_next,*u_port.port_charge_pkts,*u_port.port_dwrr_ptr_next,*u_port.port_flush_ptr_next,*u_port.q_take,*u_queue.cand_pkts,*u_queue.give_back,*u_queue.issue_discard,*u_queue.issue_normal,*u_queue.round,u_alloc.alloc_gnt_discard,u_alloc.alloc_gnt_queue,u_alloc.alloc_gnt_valid,u_alloc.alloc_ptr_mask_next

[strategy sat]
use sat
depth 5
