[tasks]
prove
prove_ring2
prove_ring8
prove_ring64
prove_return
cover
cover_return

[options]
prove: mode prove
prove_ring2: mode prove
prove_ring2: depth 2
prove_ring8: mode prove
prove_ring8: depth 2
prove_ring64: mode prove
prove_ring64: depth 2
prove_return: mode prove
prove_return: depth 2
cover: mode cover
cover: depth 16
cover_return: mode cover
cover_return: depth 22

[engines]
# the run time of abc pdr varies widely with the load of the machine, so two folds of the model race
prove: abc pdr
prove: abc pdr -d
prove_ring2: smtbmc yices
prove_ring8: smtbmc yices
prove_ring64: smtbmc yices
prove_return: smtbmc yices
cover: smtbmc yices
cover_return: smtbmc yices

[script]
prove: read_slang enf_first_reset_monitor.sv enf_pkg.sv enf_ingress_pkg.sv enf_reset_sync.sv enf_fifo_sync.sv enf_ingress_header.sv enf_ingress_owner.sv enf_ingress_frame.sv enf_ingress_check.sv enf_ingress_ctrl.sv enf_ingress_errors.sv enf_ingress.sv enf_axis_in.sv enf_egress.sv enf_axis_out.sv enf_axis_credit_formal.sv --top enf_axis_credit_formal
cover: read_slang enf_first_reset_monitor.sv enf_pkg.sv enf_ingress_pkg.sv enf_reset_sync.sv enf_fifo_sync.sv enf_ingress_header.sv enf_ingress_owner.sv enf_ingress_frame.sv enf_ingress_check.sv enf_ingress_ctrl.sv enf_ingress_errors.sv enf_ingress.sv enf_axis_in.sv enf_egress.sv enf_axis_out.sv enf_axis_credit_formal.sv --top enf_axis_credit_formal
prove_ring2: read_slang enf_first_reset_monitor.sv enf_pkg.sv enf_ingress_pkg.sv enf_reset_sync.sv enf_fifo_sync.sv enf_ingress_header.sv enf_ingress_owner.sv enf_ingress_frame.sv enf_ingress_check.sv enf_ingress_ctrl.sv enf_ingress_errors.sv enf_ingress.sv enf_axis_in.sv enf_egress.sv enf_axis_out.sv enf_axis_credit_formal.sv --top enf_axis_credit_formal -G NODE_COUNT=2 -G RING_DELAY=2
prove_ring8: read_slang enf_first_reset_monitor.sv enf_pkg.sv enf_ingress_pkg.sv enf_reset_sync.sv enf_fifo_sync.sv enf_ingress_header.sv enf_ingress_owner.sv enf_ingress_frame.sv enf_ingress_check.sv enf_ingress_ctrl.sv enf_ingress_errors.sv enf_ingress.sv enf_axis_in.sv enf_egress.sv enf_axis_out.sv enf_axis_credit_formal.sv --top enf_axis_credit_formal -G RING_DELAY=8
prove_ring64: read_slang enf_first_reset_monitor.sv enf_pkg.sv enf_ingress_pkg.sv enf_reset_sync.sv enf_fifo_sync.sv enf_ingress_header.sv enf_ingress_owner.sv enf_ingress_frame.sv enf_ingress_check.sv enf_ingress_ctrl.sv enf_ingress_errors.sv enf_ingress.sv enf_axis_in.sv enf_egress.sv enf_axis_out.sv enf_axis_credit_formal.sv --top enf_axis_credit_formal -G NODE_COUNT=64 -G RING_DELAY=64
prove_return: read_slang enf_first_reset_monitor.sv enf_pkg.sv enf_ingress_pkg.sv enf_reset_sync.sv enf_fifo_sync.sv enf_ingress_header.sv enf_ingress_owner.sv enf_ingress_frame.sv enf_ingress_check.sv enf_ingress_ctrl.sv enf_ingress_errors.sv enf_ingress.sv enf_axis_in.sv enf_egress.sv enf_axis_out.sv enf_axis_credit_formal.sv --top enf_axis_credit_formal -G RING_DELAY=8 -G SINK_BOUNDED=1 -G SINK_WAIT=2
cover_return: read_slang enf_first_reset_monitor.sv enf_pkg.sv enf_ingress_pkg.sv enf_reset_sync.sv enf_fifo_sync.sv enf_ingress_header.sv enf_ingress_owner.sv enf_ingress_frame.sv enf_ingress_check.sv enf_ingress_ctrl.sv enf_ingress_errors.sv enf_ingress.sv enf_axis_in.sv enf_egress.sv enf_axis_out.sv enf_axis_credit_formal.sv --top enf_axis_credit_formal -G RING_DELAY=8 -G SINK_BOUNDED=1 -G SINK_WAIT=2
prep -top enf_axis_credit_formal
# the witness conversion of an abc pdr counterexample fails on memory cells, so they become flops
memory_map

[files]
../../rtl/checkers/enf_first_reset_monitor.sv
../../rtl/enf_pkg.sv
../../rtl/enf_ingress_pkg.sv
../../rtl/enf_reset_sync.sv
../../rtl/enf_fifo_sync.sv
../../rtl/enf_ingress_header.sv
../../rtl/enf_ingress_owner.sv
../../rtl/enf_ingress_frame.sv
../../rtl/enf_ingress_check.sv
../../rtl/enf_ingress_ctrl.sv
../../rtl/enf_ingress_errors.sv
../../rtl/enf_ingress.sv
../../rtl/enf_axis_in.sv
../../rtl/enf_egress.sv
../../rtl/enf_axis_out.sv
enf_axis_credit_formal.sv
