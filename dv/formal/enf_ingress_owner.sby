[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
# the run time of abc pdr varies widely with the load of the machine, so two folds of the model race
prove: abc pdr
prove: abc pdr -d
cover: smtbmc yices

[script]
read_slang enf_first_reset_monitor.sv enf_pkg.sv enf_ingress_pkg.sv enf_ingress_header.sv enf_ingress_owner.sv enf_ingress_frame.sv enf_ingress_owner_formal.sv --top enf_ingress_owner_formal
prep -top enf_ingress_owner_formal

[files]
../../rtl/checkers/enf_first_reset_monitor.sv
../../rtl/enf_pkg.sv
../../rtl/enf_ingress_pkg.sv
../../rtl/enf_ingress_header.sv
../../rtl/enf_ingress_owner.sv
../../rtl/enf_ingress_frame.sv
enf_ingress_owner_formal.sv
