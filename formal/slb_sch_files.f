+incdir+rtl
rtl/slb_rst_sync.v
rtl/slb_sync_cell.v
rtl/slb_prefix_add.v
rtl/slb_sch_csr.v
rtl/slb_sch_csr_read.v
rtl/slb_sch_csr_stat.v
rtl/slb_sch_alloc.v
rtl/slb_sch_port.v
rtl/slb_sch_queue.v
rtl/slb_sch_shaper.v
rtl/slb_sch_top.v
checkers/slb_sch_formal_props.sv
slb_sch_harness.sv
