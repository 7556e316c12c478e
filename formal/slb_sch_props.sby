[tasks]
sch_packets
sch_issue
sch_order
sch_progress
sch_cover

[options]
sch_packets: mode prove
sch_packets: depth 2
sch_issue: mode prove
sch_issue: depth 4
sch_order: mode prove
sch_order: depth 4
sch_progress: mode prove
sch_progress: depth 5
sch_cover: mode cover
sch_cover: depth 14
timeout 1500

[engines]
sch_packets: smtbmc bitwuzla
sch_issue: smtbmc bitwuzla
sch_order: smtbmc bitwuzla
sch_progress: smtbmc bitwuzla
sch_cover: smtbmc yices

[script]
sch_packets: read_slang -D FORMAL -D HELPERS -f slb_sch_files.f --top slb_sch_harness
sch_issue: read_slang -D FORMAL -f slb_sch_files.f --top slb_sch_harness
sch_order: read_slang -D FORMAL -f slb_sch_files.f --top slb_sch_harness
sch_progress: read_slang -D FORMAL -D HELPERS -f slb_sch_files.f --top slb_sch_harness
sch_cover: read_slang -D FORMAL -D COVER -f slb_sch_files.f --top slb_sch_harness
prep -top slb_sch_harness
sch_packets: chformal -assert -remove c:u_props.a_issue_bits c:u_props.a_strict_order c:u_props.a_lanes c:u_props.a_progress
sch_issue: chformal -assert -remove c:u_props.a_packets c:u_props.a_grants c:u_props.a_strict_order c:u_props.a_progress
sch_order: chformal -assert -remove c:u_props.a_packets c:u_props.a_grants c:u_props.a_issue_bits c:u_props.a_lanes c:u_props.a_progress
sch_progress: chformal -assert -remove c:u_props.a_packets c:u_props.a_grants c:u_props.a_issue_bits c:u_props.a_lanes c:u_props.a_strict_order
sch_cover: chformal -assert -remove

[files]
rtl rtl
checkers dv/sch/checkers
slb_sch_files.f formal/slb_sch_files.f
slb_sch_harness.sv formal/slb_sch_harness.sv
