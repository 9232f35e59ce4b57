[tasks]
prove_depth3 depth3 prove
prove_depth4 depth4 prove
cover_depth3 depth3 cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
depth3: read_slang enf_first_reset_monitor.sv enf_fifo_sync.sv enf_fifo_sync_formal.sv --top enf_fifo_sync_formal -G DEPTH=3
depth4: read_slang enf_first_reset_monitor.sv enf_fifo_sync.sv enf_fifo_sync_formal.sv --top enf_fifo_sync_formal -G DEPTH=4
prep -top enf_fifo_sync_formal
# the witness conversion of an abc pdr counterexample fails on memory cells, so they become flops
memory_map

[files]
../../rtl/checkers/enf_first_reset_monitor.sv
../../rtl/enf_fifo_sync.sv
enf_fifo_sync_formal.sv
