function automatic slb_sch_base_test slb_sch_select_test(string name, slb_sch_env env, int unsigned seed);
  slb_sch_base_test test;
  case (name)
    "sch_random": begin
      slb_sch_random_test t = new(name, env, seed);
      test = t;
    end
    "sch_eligibility": begin
      slb_sch_eligibility_test t = new(name, env, seed);
      test = t;
    end
    "sch_strict_priority": begin
      slb_sch_strict_priority_test t = new(name, env, seed);
      test = t;
    end
    "sch_errors": begin
      slb_sch_errors_test t = new(name, env, seed);
      test = t;
    end
    "sch_apb_map": begin
      slb_sch_apb_map_test t = new(name, env, seed);
      test = t;
    end
    "sch_stats": begin
      slb_sch_stats_test t = new(name, env, seed);
      test = t;
    end
    "sch_config_traffic": begin
      slb_sch_config_traffic_test t = new(name, env, seed);
      test = t;
    end
    "sch_reset_traffic": begin
      slb_sch_reset_traffic_test t = new(name, env, seed);
      test = t;
    end
    default: test = slb_sch_select_budget_test(name, env, seed);
  endcase
  if (test == null) begin
    test = slb_sch_select_corner_test(name, env, seed);
  end
  return test;
endfunction
