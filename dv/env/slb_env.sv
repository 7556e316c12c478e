class slb_env;
  slb_vif vif;
  int num_ports;
  int num_prios;
  slb_rand rng;

  slb_adm_driver adm;
  slb_rel_driver rel;
  slb_apb_master apb;
  slb_mac_model mac;
  slb_reset_driver rst;
  slb_adm_monitor adm_mon;
  slb_rel_monitor rel_mon;
  slb_rx_driver rx;
  slb_rx_monitor rx_mon;
  slb_credit_driver crd;
  slb_scoreboard sb;

  // index of the current clock, counted from the first posedge
  longint clock;
  event clock_started;
  event clock_sampled;

  function new(slb_vif vif, int num_ports, int num_prios, int unsigned seed);
    this.vif = vif;
    this.num_ports = num_ports;
    this.num_prios = num_prios;
    rng = new(longint'(seed));
    adm = new(vif, num_ports, num_prios, rng.fork_child());
    rel = new(vif, num_ports, num_prios, rng.fork_child());
    apb = new(vif, rng.fork_child());
    mac = new(vif, num_ports, num_prios, rng.fork_child());
    rst = new(vif);
    adm_mon = new(vif, num_ports, num_prios);
    rel_mon = new(vif, num_ports, num_prios);
    sb = new(vif, num_ports, num_prios);
    rx = new(vif, num_ports, rng.fork_child());
    rx_mon = new(vif, num_ports);
    crd = new(vif, num_ports, num_prios, rng.fork_child(), sb.model);
    mac.trace = $test$plusargs("TRACE_PFC");
    adm_mon.trace = $test$plusargs("TRACE_ADM");
    rel_mon.trace = $test$plusargs("TRACE_REL");
    apb.trace = $test$plusargs("TRACE_APB");
  endfunction

  task start();
    fork
      sb.run();
      drive_loop();
      sample_loop();
    join_none
  endtask

  task drive_loop();
    forever begin
      @(posedge vif.clk);
      clock++;
      adm.drive(clock);
      rel.drive(clock);
      apb.drive(clock);
      mac.drive(clock);
      rx.drive(clock);
      crd.drive(clock);
      rst.drive(clock);
      ->clock_started;
    end
  endtask

  task sample_loop();
    forever begin
      @(negedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        adm_mon.reset();
        rel_mon.reset();
        if (apb.abort_on_reset) apb.abort();
      end
      adm_mon.sample(clock);
      rel_mon.sample(clock);
      apb.sample(clock);
      mac.sample(clock);
      rx.sample(clock);
      rx_mon.sample(clock);
      ->clock_sampled;
    end
  endtask
endclass
