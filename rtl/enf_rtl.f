rtl/enf_pkg.sv
rtl/enf_ingress_pkg.sv
rtl/enf_scan_pkg.sv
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
rtl/enf_ring_router.sv
rtl/enf_node.sv
rtl/enf_egress.sv
rtl/enf_top.sv
