[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 4

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang enf_first_reset_monitor.sv enf_pkg.sv enf_ctrl_stop.sv enf_ctrl_stop_formal.sv --top enf_ctrl_stop_formal
prep -top enf_ctrl_stop_formal

[files]
../../rtl/checkers/enf_first_reset_monitor.sv
../../rtl/enf_pkg.sv
../../rtl/enf_ctrl_stop.sv
enf_ctrl_stop_formal.sv
