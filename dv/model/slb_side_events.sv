// receive and egress events of one clock, counted by statistics and interrupts
class slb_side_events;
  // the frame that acts in this clock (last beat one clock earlier)
  bit frame_act;
  int frame_port;
  int frame_reason;
  bit frame_pause;

  // a credit error event in this clock
  bit crd_err;

  // storm events in this clock, one per egress queue
  bit storm[];

  function new(int num_queues);
    storm = new[num_queues];
  endfunction

  function void clear();
    frame_act = 0;
    frame_port = 0;
    frame_reason = 0;
    frame_pause = 0;
    crd_err = 0;
    foreach (storm[q]) storm[q] = 0;
  endfunction
endclass
