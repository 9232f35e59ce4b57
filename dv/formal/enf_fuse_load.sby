[tasks]
prove
prove_small
cover
reads
reads_cover

[options]
prove: mode prove
prove: depth 2
prove_small: mode prove
prove_small: depth 2
cover: mode cover
cover: depth 16
# the read rule is proved to a bound, because the solver time grows about threefold with every
# cycle past ten. 13 cycles hold a walk start, a header and ten record words at the shortest
# answer of the free macro.
reads: mode bmc
reads: depth 13
reads_cover: mode cover
reads_cover: depth 10

[engines]
prove: smtbmc yices
prove_small: smtbmc yices
cover: smtbmc yices
reads: smtbmc bitwuzla
reads_cover: smtbmc yices

[script]
prove: read_slang enf_first_reset_monitor.sv enf_pkg.sv enf_fuse_pkg.sv enf_fuse_ctrl.sv enf_repair_dist_load.sv enf_repair_dist_parse.sv enf_repair_dist_analyze.sv enf_repair_dist_burn.sv enf_repair_dist.sv enf_cmd_queue.sv enf_fuse.sv enf_ram_1r1w_free.sv enf_fuse_load_formal.sv --top enf_fuse_load_formal
prove_small: read_slang enf_first_reset_monitor.sv enf_pkg.sv enf_fuse_pkg.sv enf_fuse_ctrl.sv enf_repair_dist_load.sv enf_repair_dist_parse.sv enf_repair_dist_analyze.sv enf_repair_dist_burn.sv enf_repair_dist.sv enf_cmd_queue.sv enf_fuse.sv enf_ram_1r1w_free.sv enf_fuse_load_formal.sv --top enf_fuse_load_formal -G NODE_COUNT=8
cover: read_slang enf_first_reset_monitor.sv enf_pkg.sv enf_fuse_pkg.sv enf_fuse_ctrl.sv enf_repair_dist_load.sv enf_repair_dist_parse.sv enf_repair_dist_analyze.sv enf_repair_dist_burn.sv enf_repair_dist.sv enf_cmd_queue.sv enf_fuse.sv enf_ram_1r1w_free.sv enf_fuse_load_formal.sv --top enf_fuse_load_formal
prove: prep -top enf_fuse_load_formal
prove_small: prep -top enf_fuse_load_formal
cover: prep -top enf_fuse_load_formal
reads: read_slang enf_first_reset_monitor.sv enf_pkg.sv enf_fuse_pkg.sv enf_fuse_ctrl.sv enf_repair_dist_load.sv enf_fuse_walk_monitor.sv enf_fuse_load_reads_formal.sv --top enf_fuse_load_reads_formal
reads_cover: read_slang enf_first_reset_monitor.sv enf_pkg.sv enf_fuse_pkg.sv enf_fuse_ctrl.sv enf_repair_dist_load.sv enf_fuse_walk_monitor.sv enf_fuse_load_reads_formal.sv --top enf_fuse_load_reads_formal
reads: prep -top enf_fuse_load_reads_formal
reads_cover: prep -top enf_fuse_load_reads_formal

[files]
../../rtl/checkers/enf_first_reset_monitor.sv
../../rtl/enf_pkg.sv
../../rtl/enf_fuse_pkg.sv
../../rtl/enf_fuse_ctrl.sv
../../rtl/enf_repair_dist_load.sv
../../rtl/enf_repair_dist_parse.sv
../../rtl/enf_repair_dist_analyze.sv
../../rtl/enf_repair_dist_burn.sv
../../rtl/enf_repair_dist.sv
../../rtl/enf_cmd_queue.sv
../../rtl/enf_fuse.sv
enf_ram_1r1w_free.sv
enf_fuse_load_formal.sv
../../rtl/checkers/enf_fuse_walk_monitor.sv
enf_fuse_load_reads_formal.sv
