class slb_rel_driver extends slb_lane_driver #(slb_rel_item);
  logic [2:0] ect;
  logic [2:0] discard;

  function new(slb_vif vif, int num_ports, int num_prios, slb_rand rng);
    super.new(vif, num_ports, num_prios, rng, "release");
  endfunction

  virtual function void lane_extra(int lane, slb_rel_item item);
    if (item != null) begin
      ect[lane] = item.ect;
      discard[lane] = item.discard;
    end else if (noisy_idle) begin
      ect[lane] = rng.chance(50);
      discard[lane] = rng.chance(50);
    end else begin
      ect[lane] = 1'b0;
      discard[lane] = 1'b0;
    end
  endfunction

  virtual function void write_pins();
    vif.rel_req_valid <= valid;
    vif.rel_req_in_port <= $bits(vif.rel_req_in_port)'(in_port);
    vif.rel_req_prio <= $bits(vif.rel_req_prio)'(prio);
    vif.rel_req_eg_port <= $bits(vif.rel_req_eg_port)'(eg_port);
    vif.rel_req_tc <= $bits(vif.rel_req_tc)'(tc);
    vif.rel_req_cells <= cells;
    vif.rel_req_ect <= ect;
    vif.rel_req_discard <= discard;
  endfunction
endclass
