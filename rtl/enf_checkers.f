rtl/checkers/enf_first_reset_monitor.sv
rtl/checkers/enf_sync_checker.sv
rtl/checkers/enf_reset_sync_checker.sv
rtl/checkers/enf_ram_1r1w_checker.sv
rtl/checkers/enf_fifo_sync_checker.sv
rtl/checkers/enf_ingress_checker.sv
rtl/checkers/enf_ring_router_checker.sv
rtl/checkers/enf_scan_host_checker.sv
rtl/checkers/enf_scan_host_shift_checker.sv
rtl/checkers/enf_capture_ctrl_checker.sv
rtl/checkers/enf_response_compare_checker.sv
rtl/checkers/enf_fail_log_checker.sv
rtl/checkers/enf_egress_checker.sv
rtl/checkers/enf_top_checker.sv
rtl/checkers/enf_ctrl_master_checker.sv
rtl/checkers/enf_sched_checker.sv
rtl/checkers/enf_regs_checker.sv
rtl/checkers/enf_ctrl_stop_checker.sv
rtl/checkers/enf_node_checker.sv
rtl/checkers/enf_node_aon_checker.sv
rtl/checkers/enf_node_iso_checker.sv
rtl/checkers/enf_node_regs_checker.sv
rtl/checkers/enf_node_irq_checker.sv
rtl/checkers/enf_mbist_checker.sv
rtl/checkers/enf_mbist_march_checker.sv
rtl/checkers/enf_mem_collar_checker.sv
rtl/checkers/enf_bira_checker.sv
rtl/checkers/enf_result_store_checker.sv
rtl/checkers/enf_repair_regs_checker.sv
rtl/checkers/enf_repair_action_checker.sv
rtl/checkers/enf_fifo_async_checker.sv
rtl/checkers/enf_tap_bridge_checker.sv
rtl/checkers/enf_axis_in_checker.sv
rtl/checkers/enf_axis_out_checker.sv
rtl/checkers/enf_fuse_ctrl_checker.sv
rtl/checkers/enf_cmd_queue_checker.sv
rtl/checkers/enf_repair_dist_checker.sv
rtl/checkers/enf_repair_dist_parse_checker.sv
rtl/checkers/enf_repair_dist_burn_checker.sv
rtl/checkers/enf_mem_fail_log_checker.sv
rtl/checkers/enf_scan_host_list_checker.sv
rtl/checkers/enf_ingress_errors_checker.sv
rtl/checkers/enf_regs_irq_checker.sv
rtl/checkers/enf_node_cfg_checker.sv
rtl/checkers/enf_mbist_decode_checker.sv
rtl/checkers/enf_fuse_walk_monitor.sv
rtl/checkers/enf_repair_dist_load_checker.sv
rtl/checkers/enf_tap_ctrl_checker.sv
