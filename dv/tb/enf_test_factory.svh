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
    "top_scan_return_gap": begin
      enf_test_scan_return_gap scan_return_gap = new(env);
      return scan_return_gap;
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
    "top_scan_lost_both": begin
      enf_test_scan_lost_both scan_lost_both = new(env);
      return scan_lost_both;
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
    "top_scan_en_commit": begin
      enf_test_scan_en_commit scan_en_commit = new(env);
      return scan_en_commit;
    end
    "top_scan_return_only": begin
      enf_test_scan_nocompare scan_return_only = new(env);
      return scan_return_only;
    end
    "top_cfg_window": begin
      enf_test_cfg_window cfg_window = new(env);
      return cfg_window;
    end
    "top_regs": begin
      enf_test_regs regs = new(env);
      return regs;
    end
    "top_regs_window": begin
      enf_test_regs_window regs_window = new(env);
      return regs_window;
    end
    "top_regs_reset": begin
      enf_test_regs_reset regs_reset = new(env);
      return regs_reset;
    end
    "top_regs_irq": begin
      enf_test_regs_irq regs_irq = new(env);
      return regs_irq;
    end
    "top_fuse_boot", "top_fuse_target4", "top_fuse_parity", "top_fuse_header", "top_fuse_runtime",
        "top_fuse_queue", "top_fuse_reset", "top_fuse_burn", "top_fuse_retest", "top_fuse_stuck",
        "top_fuse_soft", "top_fuse_session", "top_fuse_ctrl_queue", "top_fuse_cut", "top_fuse_flow",
        "top_fuse_power", "top_fuse_header_stuck", "top_fuse_first", "top_fuse_images",
        "top_fuse_overflow": begin
      enf_fuse_case_e kind;
      enf_test_fuse fuse_test;
      case (name)
        "top_fuse_target4": kind = FUSE_TARGET4;
        "top_fuse_parity": kind = FUSE_PARITY;
        "top_fuse_header": kind = FUSE_HEADER;
        "top_fuse_runtime": kind = FUSE_RUNTIME;
        "top_fuse_queue": kind = FUSE_QUEUE;
        "top_fuse_reset": kind = FUSE_RESET;
        "top_fuse_burn": kind = FUSE_BURN;
        "top_fuse_retest": kind = FUSE_RETEST;
        "top_fuse_stuck": kind = FUSE_STUCK;
        "top_fuse_soft": kind = FUSE_SOFT;
        "top_fuse_session": kind = FUSE_SESSION;
        "top_fuse_ctrl_queue": kind = FUSE_CTRL_QUEUE;
        "top_fuse_cut": kind = FUSE_CUT;
        "top_fuse_flow": kind = FUSE_FLOW;
        "top_fuse_power": kind = FUSE_POWER;
        "top_fuse_header_stuck": kind = FUSE_HEADER_STUCK;
        "top_fuse_first": kind = FUSE_FIRST;
        "top_fuse_images": kind = FUSE_IMAGES;
        "top_fuse_overflow": kind = FUSE_OVERFLOW;
        default: kind = FUSE_BOOT;
      endcase
      fuse_test = enf_fuse_test_create(env, name, kind);
      return fuse_test;
    end
    "top_fuse_end": begin
      enf_test_fuse_end fuse_end = new(env, name);
      return fuse_end;
    end
    "top_tap_route", "top_tap_drop", "top_tap_trst", "top_axis_route", "top_axis_backpressure",
        "top_ports_ownership", "top_ports_reset", "top_noaxis_ports", "top_ports_handover",
        "top_ports_lock", "top_ports_trst", "top_ports_core_reset_tap", "top_ports_power",
        "top_tap_abort": begin
      enf_ports_case_e kind;
      enf_test_ports ports_test;
      case (name)
        "top_tap_drop": kind = PORTS_TAP_DROP;
        "top_tap_trst": kind = PORTS_TAP_TRST;
        "top_axis_route": kind = PORTS_AXIS_ROUTE;
        "top_axis_backpressure": kind = PORTS_AXIS_BACKPRESSURE;
        "top_ports_ownership": kind = PORTS_OWNERSHIP;
        "top_ports_reset": kind = PORTS_RESET;
        "top_noaxis_ports": kind = PORTS_NOAXIS;
        "top_ports_handover": kind = PORTS_HANDOVER;
        "top_ports_lock": kind = PORTS_LOCK;
        "top_ports_trst": kind = PORTS_TRST;
        "top_ports_core_reset_tap": kind = PORTS_CORE_RESET_TAP;
        "top_ports_power": kind = PORTS_POWER;
        "top_tap_abort": kind = PORTS_TAP_ABORT;
        default: kind = PORTS_TAP_ROUTE;
      endcase
      ports_test = new(env, name, kind);
      return ports_test;
    end
    "top_reset_first_access": begin
      enf_test_reset_first reset_first = new(env);
      return reset_first;
    end
    "top_tap_pause": begin
      enf_test_tap_pause tap_pause = new(env);
      return tap_pause;
    end
    "top_tap_status": begin
      enf_test_tap_status tap_status = new(env);
      return tap_status;
    end
    "top_tap_bad": begin
      enf_test_tap_bad tap_bad = new(env);
      return tap_bad;
    end
    "top_tap_stall", "top_tap_wait": begin
      enf_test_tap_cut tap_cut = new(env, name);
      return tap_cut;
    end
    "top_mbist_repair": begin
      enf_test_mbist_repair mbist_repair = new(env);
      return mbist_repair;
    end
    "top_mbist_options": begin
      enf_test_mbist_options mbist_options = new(env);
      return mbist_options;
    end
    "top_mbist_refusals": begin
      enf_test_mbist_refusals mbist_refusals = new(env);
      return mbist_refusals;
    end
    "top_mbist_power": begin
      enf_test_mbist_power mbist_power = new(env);
      return mbist_power;
    end
    "top_mbist_ignored": begin
      enf_test_mbist_ignored mbist_ignored = new(env);
      return mbist_ignored;
    end
    "top_mbist_ignored_cut": begin
      enf_test_mbist_ignored_cut mbist_ignored_cut = new(env);
      return mbist_ignored_cut;
    end
    "top_mbist_stop_status", "top_mbist_stop_empty": begin
      enf_test_mbist_stop mbist_stop = new(env, name);
      return mbist_stop;
    end
    "top_mbist_stop_quiet": begin
      enf_test_mbist_stop_quiet mbist_stop_quiet = new(env, name);
      return mbist_stop_quiet;
    end
    "top_mbist_example": begin
      enf_test_mbist_example mbist_example = new(env, name);
      return mbist_example;
    end
    "top_mbist_cap", "top_mbist_cap_lowered": begin
      enf_test_mbist_cap mbist_cap = new(env, name);
      return mbist_cap;
    end
    "top_mbist_throughput": begin
      enf_test_mbist_throughput mbist_throughput = new(env);
      return mbist_throughput;
    end
    "top_mbist_bad_spare": begin enf_test_mbist_bad_spare bad_spare = new(env); return bad_spare; end
    "top_repair_state": begin
      enf_test_repair_state repair_state = new(env, name);
      return repair_state;
    end
    "top_axis_throughput": begin enf_test_axis_throughput throughput = new(env); return throughput; end
    "top_ports_random": begin enf_test_ports_random ports_random = new(env); return ports_random; end
    default: return null;
  endcase
endfunction
