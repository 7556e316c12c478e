[options]

[gold]
read_verilog -defer -I @GOLD@/rtl @GOLD@/rtl/slb_csr.v @GOLD@/rtl/slb_csr_bank.v @GOLD@/rtl/slb_csr_ecn.v @GOLD@/rtl/slb_csr_stat.v @GOLD@/rtl/slb_csr_stat_cnt.v
read_verilog -defer -I @GOLD@/rtl @GOLD@/rtl/slb_cnt.v @ROOT@/formal/equiv/slb_wm_clear_equiv.v
prep -top slb_wm_clear_equiv
flatten
async2sync

[gate]
read_verilog -defer -I @GATE@/rtl @GATE@/rtl/slb_csr.v @GATE@/rtl/slb_csr_bank.v @GATE@/rtl/slb_csr_ecn.v @GATE@/rtl/slb_csr_stat.v @GATE@/rtl/slb_csr_stat_cnt.v
read_verilog -defer -I @GATE@/rtl @GATE@/rtl/slb_cnt.v @ROOT@/formal/equiv/slb_wm_clear_equiv.v
prep -top slb_wm_clear_equiv
flatten
async2sync

# The clear kind and index differ between the two outside the clock after a
# clear. They, the valid strobe and every decode of them in the counter file
# stay inside their partitions, so the strobe that qualifies each use is seen
# together with the registers it qualifies.
[match *]
gold-nomatch *wm_clr_valid*
gold-nomatch *wm_clr_kind*
gold-nomatch *wm_clr_index*
gold-nomatch *cnt_wm_clr_*
gate-nomatch *wm_clr_valid*
gate-nomatch *wm_clr_kind*
gate-nomatch *wm_clr_index*
gate-nomatch *cnt_wm_clr_*

[strategy sat]
use sat
depth 5
