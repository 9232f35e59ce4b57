+incdir+dv/model
+incdir+dv/tb
+incdir+dv/tests/cases
dv/model/enf_dv_pkg.sv
dv/tb/enf_tb_pkg.sv
dv/tb/enf_chain_pkg.sv
dv/tb/enf_tb_if.sv
dv/tb/enf_apb_if.sv
dv/tb/enf_tap_if.sv
dv/tb/enf_axis_if.sv
dv/tb/enf_tb_env_pkg.sv
dv/tb/enf_hop_monitor.sv
dv/tests/cases/cores/enf_core_cells.v
dv/tb/enf_chain_buffer.sv
dv/tb/enf_chain_core.sv
dv/tb/enf_chain_bank.sv
dv/tb/enf_sram_model.sv
dv/tb/enf_sram_bank.sv
dv/tb/enf_efuse_model.sv
dv/tb/tb_top.sv
dv/tb/enf_dpi.c
