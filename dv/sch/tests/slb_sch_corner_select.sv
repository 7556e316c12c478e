function automatic slb_sch_base_test slb_sch_select_corner_test(string name, slb_sch_env env, int unsigned seed);
  case (name)
    "sch_bucket_zero": begin
      slb_sch_bucket_zero_test test = new(name, env, seed);
      return test;
    end
    "sch_corners": begin
      slb_sch_corners_test test = new(name, env, seed);
      return test;
    end
    default: return null;
  endcase
endfunction
