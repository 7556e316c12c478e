typedef class slb_sch_scoreboard;

class slb_sch_env;
  virtual slb_sch_if vif;
  int num_ports;
  int num_prios;
  int num_queues;
  slb_sch_rand rng;

  slb_sch_apb_master apb;
  slb_sch_qm_model qm;
  slb_sch_elig_driver elig;
  slb_sch_reset_driver rst;
  slb_sch_grant_monitor mon;
  slb_sch_scoreboard sb;

  // index of the current clock, counted from the first posedge
  longint clock;
  event clock_started;
  event clock_sampled;
  bit running;

  // irq by clock
  bit irq_history[$];

  function new(virtual slb_sch_if vif, int unsigned seed);
    this.vif = vif;
    num_ports = `SLB_NUM_PORTS;
    num_prios = `SLB_NUM_PRIOS;
    num_queues = num_ports * num_prios;
    rng = new(longint'(seed));
    apb = new(vif, rng.fork_child());
    qm = new(vif, num_queues, slb_sch_reg_pkg::QUEUE_W, rng.fork_child());
    elig = new(vif, num_queues, rng.fork_child());
    rst = new(vif, rng.fork_child());
    mon = new(qm, num_ports, num_prios);
    sb = new(vif);
    apb.trace = $test$plusargs("TRACE_APB");
    qm.trace = $test$plusargs("TRACE_QM");
  endfunction

  task run();
    if (running) return;
    running = 1;
    fork
      sb.run();
      drive_loop();
      sample_loop();
    join_none
  endtask

  // first clock at or after a clock with irq high, or -1
  function longint irq_rise_clock(longint from);
    for (longint c = from; c < irq_history.size(); c++) if (irq_history[c]) return c;
    return -1;
  endfunction

  task drive_loop();
    forever begin
      @(posedge vif.clk);
      clock++;
      rst.drive(clock);
      qm.drive(clock);
      elig.drive(clock);
      apb.drive(clock);
      ->clock_started;
    end
  endtask

  task sample_loop();
    forever begin
      @(negedge vif.clk);
      if (vif.rst_n !== 1'b1) mon.overhead = 20;
      while (irq_history.size() < clock) irq_history.push_back(0);
      irq_history.push_back(vif.irq === 1'b1);
      qm.sample(clock);
      mon.sample(clock);
      apb.sample(clock);
      ->clock_sampled;
    end
  endtask
endclass
