[tasks]
adm
cons
rel
pfctx
egr
rel_cover
pfctx_cover
egr_cover

[options]
adm: mode prove
adm: depth 6
cons: mode bmc
cons: depth 3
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
cons: smtbmc yices
rel: smtbmc yices
pfctx: smtbmc yices
egr: smtbmc yices
rel_cover: smtbmc yices
pfctx_cover: smtbmc yices
egr_cover: smtbmc yices

[script]
adm: read_slang -D FORMAL -f files.f --top slb_adm_harness
cons: read_slang -D FORMAL -f files.f --top slb_cons_harness
rel: read_slang -D FORMAL -f files.f --top slb_rel_harness
pfctx: read_slang -D FORMAL -f files.f --top slb_pfctx_harness
egr: read_slang -D FORMAL -f files.f --top slb_egr_harness
rel_cover: read_slang -D FORMAL -D COVER -f files.f --top slb_rel_harness
pfctx_cover: read_slang -D FORMAL -D COVER -f files.f --top slb_pfctx_harness
egr_cover: read_slang -D FORMAL -D COVER -f files.f --top slb_egr_harness
adm: prep -top slb_adm_harness
cons: prep -top slb_cons_harness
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
