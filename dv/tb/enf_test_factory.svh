function automatic enf_test enf_test_factory(input string name, input enf_env env);
  enf_test_latency          latency;
  enf_test_unicast          unicast;
  enf_test_group_broadcast  group_broadcast;
  enf_test_bypass           bypass;
  enf_test_power_cycle_lost power_cycle_lost;
  enf_test_reset_traffic    reset_traffic;
  enf_test_source_routing   source_routing;
  enf_test_random           random;
  enf_test_negative         negative;
  case (name)
    "top_latency": begin
      latency = new(env);
      return latency;
    end
    "top_unicast": begin
      unicast = new(env);
      return unicast;
    end
    "top_cfg_off_reserved": begin
      unicast = new(env, "top_cfg_off_reserved", 1'b1);
      return unicast;
    end
    "top_group_broadcast": begin
      group_broadcast = new(env);
      return group_broadcast;
    end
    "top_bypass": begin
      bypass = new(env);
      return bypass;
    end
    "top_power_cycle_lost": begin
      power_cycle_lost = new(env);
      return power_cycle_lost;
    end
    "top_reset_traffic": begin
      reset_traffic = new(env);
      return reset_traffic;
    end
    "top_source_routing": begin
      source_routing = new(env);
      return source_routing;
    end
    "top_random": begin
      random = new(env);
      return random;
    end
    "top_negative": begin
      negative = new(env);
      return negative;
    end
    "top_scan_compare": begin
      enf_test_scan_compare scan_compare = new(env);
      return scan_compare;
    end
    "top_scan_example": begin
      enf_test_scan_example scan_example = new(env);
      return scan_example;
    end
    "top_scan_return": begin
      enf_test_scan_return scan_return = new(env);
      return scan_return;
    end
    "top_scan_reconfig": begin
      enf_test_scan_reconfig scan_reconfig = new(env);
      return scan_reconfig;
    end
    "top_scan_crc": begin
      enf_test_scan_crc scan_crc = new(env);
      return scan_crc;
    end
    "top_scan_lost": begin
      enf_test_scan_lost scan_lost = new(env);
      return scan_lost;
    end
    "top_scan_segments": begin
      enf_test_scan_segments scan_segments = new(env);
      return scan_segments;
    end
    "top_scan_pending": begin
      enf_test_scan_pending scan_pending = new(env);
      return scan_pending;
    end
    "top_scan_overrun": begin
      enf_test_scan_overrun scan_overrun = new(env);
      return scan_overrun;
    end
    "top_efficiency": begin
      enf_test_scan_efficiency efficiency = new(env);
      return efficiency;
    end
    "top_scan_return_only": begin
      enf_test_scan_nocompare scan_return_only = new(env);
      return scan_return_only;
    end
    default: return null;
  endcase
endfunction
