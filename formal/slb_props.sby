[tasks]
adm
cons_step
cons
cons_sum
rel
pfctx
egr
rel_cover
pfctx_cover
egr_cover

[options]
adm: mode prove
adm: depth 6
cons_step: mode prove
cons_step: depth 2
cons: mode prove
cons: depth 2
cons_sum: mode bmc
cons_sum: depth 3
rel: mode bmc
rel: depth 5
pfctx: mode prove
pfctx: depth 4
egr: mode bmc
egr: depth 5
rel_cover: mode cover
rel_cover: depth 7
pfctx_cover: mode cover
pfctx_cover: depth 12
egr_cover: mode cover
egr_cover: depth 6
timeout 1500

[engines]
adm: smtbmc yices
cons_step: smtbmc yices
cons: smtbmc yices
cons_sum: smtbmc yices
rel: smtbmc yices
pfctx: smtbmc yices
egr: smtbmc yices
rel_cover: smtbmc yices
pfctx_cover: smtbmc yices
egr_cover: smtbmc yices

[script]
adm: read_slang -D FORMAL -f files.f --top slb_adm_harness
cons_step: read_slang -D FORMAL -D CNT_STEP -f files.f --top slb_cons_harness
cons: read_slang -D FORMAL -f files.f --top slb_cons_harness
cons_sum: read_slang -D FORMAL -f files.f --top slb_cons_harness
rel: read_slang -D FORMAL -f files.f --top slb_rel_harness
pfctx: read_slang -D FORMAL -f files.f --top slb_pfctx_harness
egr: read_slang -D FORMAL -f files.f --top slb_egr_harness
rel_cover: read_slang -D FORMAL -D COVER -f files.f --top slb_rel_harness
pfctx_cover: read_slang -D FORMAL -D COVER -f files.f --top slb_pfctx_harness
egr_cover: read_slang -D FORMAL -D COVER -f files.f --top slb_egr_harness
adm: prep -top slb_adm_harness
cons_step: prep -top slb_cons_harness
cons: prep -top slb_cons_harness
cons_sum: prep -top slb_cons_harness
cons: flatten
cons_sum: flatten
cons: cutpoint w:u_cnt.g_pg*.min_c1 w:u_cnt.g_pg*.shared_c1 w:u_cnt.g_pg*.hdrm_c1 w:u_cnt.g_pg*.ghdrm_c1 w:u_cnt.g_pg*.level_c1 w:u_cnt.g_queue*.depth_c1 w:u_cnt.g_pool*.used_c1 w:u_cnt.cnt_ghdrm_used_c1 w:u_cnt.cnt_total_c1
cons_sum: cutpoint w:u_cnt.g_pg*.min_c1 w:u_cnt.g_pg*.shared_c1 w:u_cnt.g_pg*.hdrm_c1 w:u_cnt.g_pg*.ghdrm_c1 w:u_cnt.g_pg*.level_c1 w:u_cnt.g_queue*.depth_c1 w:u_cnt.g_pool*.used_c1 w:u_cnt.cnt_ghdrm_used_c1 w:u_cnt.cnt_total_c1
cons: chformal -assert -remove c:a_total_balance c:a_pg_sum c:a_pool_sum c:a_ghdrm_sum c:a_pg_level
cons_sum: chformal -assert2assume c:a_pg_counters c:a_queue_counters c:a_pool_counters c:a_global_counters
rel: prep -top slb_rel_harness
rel_cover: prep -top slb_rel_harness
pfctx: prep -top slb_pfctx_harness
pfctx_cover: prep -top slb_pfctx_harness
egr: prep -top slb_egr_harness
egr_cover: prep -top slb_egr_harness

[files]
rtl rtl
checkers dv/checkers
files.f formal/files.f
slb_adm_harness.sv formal/slb_adm_harness.sv
slb_cons_harness.sv formal/slb_cons_harness.sv
slb_rel_harness.sv formal/slb_rel_harness.sv
slb_pfctx_harness.sv formal/slb_pfctx_harness.sv
slb_egr_harness.sv formal/slb_egr_harness.sv
