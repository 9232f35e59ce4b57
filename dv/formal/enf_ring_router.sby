[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
# the run time of abc pdr varies widely with the load of the machine, so two folds of the model race
prove: abc pdr
prove: abc pdr -d
cover: smtbmc yices

[script]
read_slang enf_first_reset_monitor.sv enf_pkg.sv enf_sync.sv enf_reset_sync.sv enf_ring_router.sv enf_ring_router_formal.sv --top enf_ring_router_formal
prep -top enf_ring_router_formal

[files]
../../rtl/checkers/enf_first_reset_monitor.sv
../../rtl/enf_pkg.sv
../../rtl/enf_sync.sv
../../rtl/enf_reset_sync.sv
../../rtl/enf_ring_router.sv
enf_ring_router_formal.sv
