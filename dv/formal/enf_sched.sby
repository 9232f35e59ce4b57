[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang enf_first_reset_monitor.sv enf_pkg.sv enf_sched.sv enf_sched_formal.sv --top enf_sched_formal -G NODE_COUNT=4
prep -top enf_sched_formal

[files]
../../rtl/checkers/enf_first_reset_monitor.sv
../../rtl/enf_pkg.sv
../../rtl/enf_sched.sv
enf_sched_formal.sv
