[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang enf_first_reset_monitor.sv enf_pkg.sv enf_fuse_pkg.sv enf_cmd_queue.sv enf_cmd_queue_formal.sv --top enf_cmd_queue_formal
prep -top enf_cmd_queue_formal

[files]
../../rtl/checkers/enf_first_reset_monitor.sv
../../rtl/enf_pkg.sv
../../rtl/enf_fuse_pkg.sv
../../rtl/enf_cmd_queue.sv
enf_cmd_queue_formal.sv
