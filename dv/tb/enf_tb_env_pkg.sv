package enf_tb_env_pkg;
  timeunit 1ps; timeprecision 1ps;

  import enf_pkg::*;
  import enf_dv_pkg::*;
  import enf_tb_pkg::*;

  typedef enum logic [3:0] {
    TAP_IR_PACKET    = 4'h2,
    TAP_IR_TAPSTATUS = 4'h3,
    TAP_IR_BYPASS    = 4'hF
  } enf_tap_ir_e;

  typedef struct packed {
    logic [22:0] reserved;
    logic [3:0]  level;
    logic        owner;
    logic        dropped;
    logic        empty;
    logic        full;
    logic        core_reset;
  } enf_tap_status_t;

  `include "enf_tb_action.svh"
  `include "enf_apb_driver.svh"
  `include "enf_tap_monitor.svh"
  `include "enf_tap_driver.svh"
  `include "enf_axis_driver.svh"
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
  `include "enf_test_scan_return_gap.svh"
  `include "enf_test_scan_reconfig.svh"
  `include "enf_test_scan_crc.svh"
  `include "enf_test_scan_lost.svh"
  `include "enf_test_scan_lost_both.svh"
  `include "enf_test_scan_segments.svh"
  `include "enf_test_scan_pending.svh"
  `include "enf_test_scan_overrun.svh"
  `include "enf_test_scan_efficiency.svh"
  `include "enf_test_scan_nocompare.svh"
  `include "enf_test_cfg_window.svh"
  `include "enf_test_scan_en_commit.svh"
  `include "enf_test_regs_base.svh"
  `include "enf_test_regs.svh"
  `include "enf_test_regs_reset.svh"
  `include "enf_test_fuse.svh"
  `include "enf_test_fuse_end.svh"
  `include "enf_test_regs_irq.svh"
  `include "enf_test_tap.svh"
  `include "enf_test_tap_host.svh"
  `include "enf_test_reset_first.svh"
  `include "enf_test_tap_pause.svh"
  `include "enf_test_tap_status.svh"
  `include "enf_test_tap_bad.svh"
  `include "enf_test_tap_cut.svh"
  `include "enf_test_ports_random.svh"
  `include "enf_test_mbist_base.svh"
  `include "enf_test_mbist_repair.svh"
  `include "enf_test_mbist_options.svh"
  `include "enf_test_mbist_refusals.svh"
  `include "enf_test_mbist_power.svh"
  `include "enf_test_mbist_ignored.svh"
  `include "enf_test_mbist_ignored_cut.svh"
  `include "enf_test_mbist_stop.svh"
  `include "enf_test_mbist_stop_quiet.svh"
  `include "enf_test_mbist_example.svh"
  `include "enf_test_mbist_throughput.svh"
  `include "enf_test_mbist_cap.svh"
  `include "enf_test_mbist_bad_spare.svh"
  `include "enf_test_repair_state.svh"
  `include "enf_test_axis_throughput.svh"
  `include "enf_test_factory.svh"

endpackage
