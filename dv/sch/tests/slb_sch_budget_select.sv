function automatic slb_sch_base_test slb_sch_select_budget_test(string name, slb_sch_env env, int unsigned seed);
  case (name)
    "sch_full_rate": begin
      slb_sch_full_rate_test test = new(name, env, seed);
      return test;
    end
    "sch_one_port": begin
      slb_sch_one_port_test test = new(name, env, seed);
      return test;
    end
    "sch_two_port_flush": begin
      slb_sch_two_port_flush_test test = new(name, env, seed);
      return test;
    end
    "sch_first_grant": begin
      slb_sch_first_grant_test test = new(name, env, seed);
      return test;
    end
    "sch_dwrr_shares": begin
      slb_sch_dwrr_shares_test test = new(name, env, seed);
      return test;
    end
    "sch_dwrr_min_quantum": begin
      slb_sch_dwrr_min_quantum_test test = new(name, env, seed);
      return test;
    end
    "sch_reset_values": begin
      slb_sch_reset_values_test test = new(name, env, seed);
      return test;
    end
    "sch_shaper_rates": begin
      slb_sch_shaper_rates_test test = new(name, env, seed);
      return test;
    end
    "sch_shaper_burst_one": begin
      slb_sch_shaper_burst_one_test test = new(name, env, seed);
      return test;
    end
    "sch_shaper_burst_floor": begin
      slb_sch_shaper_burst_floor_test test = new(name, env, seed);
      return test;
    end
    "sch_grant_rate_estimates": begin
      slb_sch_grant_rate_estimates_test test = new(name, env, seed);
      return test;
    end
    default: return null;
  endcase
endfunction
