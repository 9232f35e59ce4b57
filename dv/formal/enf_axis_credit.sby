[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
# the run time of abc pdr varies widely with the load of the machine, so two folds of the model race
prove: abc pdr
prove: abc pdr -d
cover: smtbmc yices

[script]
read_slang enf_first_reset_monitor.sv enf_pkg.sv enf_ingress_pkg.sv enf_reset_sync.sv enf_fifo_sync.sv enf_ingress_header.sv enf_ingress_owner.sv enf_ingress_frame.sv enf_ingress_check.sv enf_ingress_ctrl.sv enf_ingress_errors.sv enf_ingress.sv enf_axis_in.sv enf_egress.sv enf_axis_out.sv enf_axis_credit_formal.sv --top enf_axis_credit_formal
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
