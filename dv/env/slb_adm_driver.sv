class slb_adm_driver extends slb_lane_driver #(slb_adm_item);
  function new(slb_vif vif, int num_ports, int num_prios, slb_rand rng);
    super.new(vif, num_ports, num_prios, rng, "admission");
  endfunction

  virtual function void write_pins();
    vif.adm_req_valid <= valid;
    vif.adm_req_in_port <= $bits(vif.adm_req_in_port)'(in_port);
    vif.adm_req_prio <= $bits(vif.adm_req_prio)'(prio);
    vif.adm_req_eg_port <= $bits(vif.adm_req_eg_port)'(eg_port);
    vif.adm_req_tc <= $bits(vif.adm_req_tc)'(tc);
    vif.adm_req_cells <= cells;
  endfunction
endclass
