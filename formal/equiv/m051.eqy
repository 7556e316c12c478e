[options]

[gold]
read_verilog -defer -I @GOLD@/rtl @GOLD@/rtl/slb_egr_queue.v @GOLD@/rtl/slb_lane_sum.v @GOLD@/rtl/slb_csa.v @GOLD@/rtl/slb_prefix_add.v
prep -top slb_egr_queue
flatten
async2sync

[gate]
read_verilog -defer -I @GATE@/rtl @GATE@/rtl/slb_egr_queue.v @GATE@/rtl/slb_lane_sum.v @GATE@/rtl/slb_csa.v @GATE@/rtl/slb_prefix_add.v
prep -top slb_egr_queue
flatten
async2sync

# The fault lowers S - B + RET by one. It feeds only the clamp of the next
# borrow, where a want of exactly the room gives S both ways. That holds only
# with the kept borrow, the want and the room formed from the same registers,
# so the queue's combinational nets are not matched and every partition runs
# from registers and ports to registers and ports.
[match *]
gold-nomatch *borrow_left*
gold-nomatch *borrow_room*
gold-nomatch *borrow_over*
gold-nomatch *borrow_sum*
gold-nomatch *borrow_kept*
gold-nomatch *borrow_less*
gold-nomatch *ret_covered*
gold-nomatch *wanted*
gold-nomatch *room_row*
gold-nomatch *room_carry*
gold-nomatch *ret_wide*
gold-nomatch *con_wide*
gold-nomatch *con_fits*
gold-nomatch *room_short*
gold-nomatch *con_over*
gold-nomatch *over_rsv*
gold-nomatch *over_held*
gold-nomatch *over_none*
gold-nomatch *rsv_row*
gold-nomatch *rsv_carry*
gold-nomatch *held_row*
gold-nomatch *held_carry*
gold-nomatch *held_left*
gold-nomatch *held_room*
gold-nomatch *rsv_room*
gold-nomatch *left_row*
gold-nomatch *left_carry*
gold-nomatch *rsv_kept*
gold-nomatch *rsv_con*
gold-nomatch *rsv_next*
gold-nomatch *borrow_next*
gold-nomatch *u_*
gate-nomatch *borrow_left*
gate-nomatch *borrow_room*
gate-nomatch *borrow_over*
gate-nomatch *borrow_sum*
gate-nomatch *borrow_kept*
gate-nomatch *borrow_less*
gate-nomatch *ret_covered*
gate-nomatch *wanted*
gate-nomatch *room_row*
gate-nomatch *room_carry*
gate-nomatch *ret_wide*
gate-nomatch *con_wide*
gate-nomatch *con_fits*
gate-nomatch *room_short*
gate-nomatch *con_over*
gate-nomatch *over_rsv*
gate-nomatch *over_held*
gate-nomatch *over_none*
gate-nomatch *rsv_row*
gate-nomatch *rsv_carry*
gate-nomatch *held_row*
gate-nomatch *held_carry*
gate-nomatch *held_left*
gate-nomatch *held_room*
gate-nomatch *rsv_room*
gate-nomatch *left_row*
gate-nomatch *left_carry*
gate-nomatch *rsv_kept*
gate-nomatch *rsv_con*
gate-nomatch *rsv_next*
gate-nomatch *borrow_next*
gate-nomatch *u_*

[strategy sat]
use sat
depth 5
