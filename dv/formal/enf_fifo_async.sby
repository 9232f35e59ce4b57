[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40
multiclock on

[engines]
# the run time of abc pdr varies widely with the load of the machine, so two folds of the model race
prove: abc pdr
prove: abc pdr -d
cover: smtbmc yices

[script]
read_slang enf_first_reset_monitor.sv enf_reset_sync.sv enf_sync.sv enf_fifo_async.sv enf_fifo_async_formal.sv --top enf_fifo_async_formal
prep -top enf_fifo_async_formal
# the witness conversion of an abc pdr counterexample fails on memory cells, so they become flops
memory_map

[files]
../../rtl/checkers/enf_first_reset_monitor.sv
../../rtl/enf_reset_sync.sv
../../rtl/enf_sync.sv
../../rtl/enf_fifo_async.sv
enf_fifo_async_formal.sv
