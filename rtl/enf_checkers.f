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
