[tasks]
latency
counters
view
pfc

[options]
latency: mode prove
counters: mode bmc
counters: depth 11
view: mode bmc
view: depth 11
pfc: mode bmc
pfc: depth 14
timeout 1500

[engines]
latency: abc pdr
counters: smtbmc bitwuzla
view: smtbmc bitwuzla
pfc: smtbmc --nopresat yices

[script]
latency: read_slang -D FORMAL -G CHECKS=1 -G READS=0 -f files.f --top slb_formal_top
counters: read_slang -D FORMAL -G CHECKS=2 -G READS=1 -f files.f --top slb_formal_top
view: read_slang -D FORMAL -G CHECKS=4 -G READS=0 -f files.f --top slb_formal_top
pfc: read_slang -D FORMAL -G CHECKS=24 -G READS=0 -G RELEASES=0 -f files.f --top slb_formal_top
prep -top slb_formal_top

[files]
rtl rtl
checkers dv/checkers
slb_formal_top.sv formal/slb_formal_top.sv
files.f formal/files.f
