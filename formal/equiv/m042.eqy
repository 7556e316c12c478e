[options]

[gold]
read_verilog -defer -I @GOLD@/rtl @GOLD@/rtl/slb_csr.v @GOLD@/rtl/slb_csr_bank.v @GOLD@/rtl/slb_csr_ecn.v @GOLD@/rtl/slb_csr_stat.v @GOLD@/rtl/slb_csr_stat_cnt.v
read_verilog -defer -I @GOLD@/rtl @GOLD@/rtl/slb_pfcrx.v @ROOT@/formal/equiv/slb_evt_port_equiv.v
prep -top slb_evt_port_equiv
flatten
async2sync

[gate]
read_verilog -defer -I @GATE@/rtl @GATE@/rtl/slb_csr.v @GATE@/rtl/slb_csr_bank.v @GATE@/rtl/slb_csr_ecn.v @GATE@/rtl/slb_csr_stat.v @GATE@/rtl/slb_csr_stat_cnt.v
read_verilog -defer -I @GATE@/rtl @GATE@/rtl/slb_pfcrx.v @ROOT@/formal/equiv/slb_evt_port_equiv.v
prep -top slb_evt_port_equiv
flatten
async2sync

# The event port differs between the two in every clock without a frame end.
# It, its decodes and the strobes that qualify them stay unmatched, so that
# each use of the port is seen together with the frame end that loaded it.
[match *]
gold-nomatch *evt_port*
gold-nomatch *port_hot_f2*
gold-nomatch *rx_here*
gold-nomatch *evt_rx_q*
gold-nomatch *evt_rx_accept*
gold-nomatch *evt_rx_reject*
gold-nomatch *evt_rx_port_q*
gold-nomatch *load_prio_f2*
gold-nomatch *accept_f1*
gate-nomatch *evt_port*
gate-nomatch *port_hot_f2*
gate-nomatch *rx_here*
gate-nomatch *evt_rx_q*
gate-nomatch *evt_rx_accept*
gate-nomatch *evt_rx_reject*
gate-nomatch *evt_rx_port_q*
gate-nomatch *load_prio_f2*
gate-nomatch *accept_f1*

# the event strobe is an output and is compared, so its register and every
# name it passes through join the partitions that read it
[partition *]
sticky *evt_valid*

[strategy sat]
use sat
depth 5
