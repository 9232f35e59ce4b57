rtl/enf_pkg.sv
rtl/enf_ingress_pkg.sv
rtl/enf_scan_pkg.sv
rtl/enf_node_pkg.sv
rtl/enf_node_cfg_check.sv
rtl/enf_ctrl_stop.sv
rtl/enf_node_regs.sv
rtl/enf_node_irq.sv
rtl/enf_fuse_pkg.sv
rtl/enf_fuse_ctrl.sv
rtl/enf_repair_dist_load.sv
rtl/enf_repair_dist_parse.sv
rtl/enf_repair_dist_analyze.sv
rtl/enf_repair_dist_burn.sv
rtl/enf_repair_dist.sv
rtl/enf_cmd_queue.sv
rtl/enf_fuse.sv
rtl/enf_mbist_pkg.sv
rtl/enf_sync.sv
rtl/enf_reset_sync.sv
rtl/enf_ram_1r1w.sv
rtl/enf_fifo_sync.sv
rtl/enf_ingress_header.sv
rtl/enf_ingress_owner.sv
rtl/enf_ingress_frame.sv
rtl/enf_ingress_check.sv
rtl/enf_ingress_ctrl.sv
rtl/enf_ingress_errors.sv
rtl/enf_ingress.sv
rtl/enf_scan_host_frame.sv
rtl/enf_scan_host_list.sv
rtl/enf_scan_host_pattern.sv
rtl/enf_capture_ctrl.sv
rtl/enf_scan_host_shift.sv
rtl/enf_scan_host_return.sv
rtl/enf_response_compare.sv
rtl/enf_fail_log.sv
rtl/enf_scan_host.sv
rtl/enf_node_cfg.sv
rtl/enf_node_status.sv
rtl/enf_node_part_status.sv
rtl/enf_ring_router.sv
rtl/enf_mbist_decode.sv
rtl/enf_mbist_session.sv
rtl/enf_mbist_march.sv
rtl/enf_mem_collar.sv
rtl/enf_mem_fail_log.sv
rtl/enf_mbist.sv
rtl/enf_bira_pkg.sv
rtl/enf_bira_step.sv
rtl/enf_bira_alloc.sv
rtl/enf_bira.sv
rtl/enf_result_store.sv
rtl/enf_repair_regs.sv
rtl/enf_repair_action.sv
rtl/enf_node_scan.sv
rtl/enf_node_store.sv
rtl/enf_node_part.sv
rtl/enf_node_iso.sv
rtl/enf_node_aon.sv
rtl/enf_node.sv
rtl/enf_egress.sv
rtl/enf_regs_pkg.sv
rtl/enf_ctrl_master.sv
rtl/enf_sched.sv
rtl/enf_regs_irq.sv
rtl/enf_regs_block.sv
rtl/enf_regs.sv
rtl/enf_head.sv
rtl/enf_top.sv
rtl/enf_tap_pkg.sv
rtl/enf_fifo_async.sv
rtl/enf_tap_ctrl.sv
rtl/enf_tap_data.sv
rtl/enf_tap_bridge.sv
rtl/enf_axis_in.sv
rtl/enf_axis_out.sv
