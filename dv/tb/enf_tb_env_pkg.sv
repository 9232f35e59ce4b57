package enf_tb_env_pkg;
  timeunit 1ps; timeprecision 1ps;

  import enf_pkg::*;
  import enf_dv_pkg::*;
  import enf_tb_pkg::*;

  `include "enf_tb_action.svh"
  `include "enf_tp_driver.svh"
  `include "enf_tp_monitor.svh"
  `include "enf_env.svh"
  `include "enf_test.svh"
  `include "enf_test_latency.svh"
  `include "enf_test_unicast.svh"
  `include "enf_test_group_broadcast.svh"
  `include "enf_test_bypass.svh"
  `include "enf_test_power_cycle_lost.svh"
  `include "enf_test_reset_traffic.svh"
  `include "enf_test_source_routing.svh"
  `include "enf_test_random.svh"
  `include "enf_test_negative.svh"
  `include "enf_test_scan_base.svh"
  `include "enf_test_scan_compare.svh"
  `include "enf_test_scan_example.svh"
  `include "enf_test_scan_return.svh"
  `include "enf_test_scan_reconfig.svh"
  `include "enf_test_scan_crc.svh"
  `include "enf_test_scan_lost.svh"
  `include "enf_test_scan_segments.svh"
  `include "enf_test_scan_pending.svh"
  `include "enf_test_scan_overrun.svh"
  `include "enf_test_scan_efficiency.svh"
  `include "enf_test_scan_nocompare.svh"
  `include "enf_test_factory.svh"

endpackage
