current_design enf_top

# clocks
create_clock -name clk -period 2604 [get_ports clk]
create_clock -name tck -period 20000 [get_ports tck]

# tck and clk are unrelated. They are not declared asynchronous as a group, because that would
# override the maximum delays of the tap crossings, so each crossing is constrained on its own, and
# one left out is timed as a synchronous path, which fails make synth with a timer warning.

set tck_inputs [get_ports {tms tdi}]
set tck_outputs [get_ports {tdo tdo_en}]
set async_inputs [get_ports {rst_n trst_n node_power_on*}]
set clk_inputs [get_ports {tp_in_* axis_in_tvalid axis_in_tdata* axis_in_tlast axis_out_tready
  apb_psel apb_penable apb_pwrite apb_paddr* apb_pwdata* apb_pstrb* apb_pprot*
  fuse_read_valid fuse_read_data*}]
set clk_outputs [get_ports {tp_out_* axis_in_tready axis_out_tvalid axis_out_tdata* axis_out_tlast
  apb_prdata* apb_pready apb_pslverr irq fuse_read_en fuse_program_en
  fuse_addr* fuse_bit*}]
set node_inputs [get_ports {scan_so* mem_rdata* mem_desc*}]
set node_outputs [get_ports {scan_si* scan_en* cg_en* mem_req* mem_repair*}]

# core-clock ports
set port_delay_max 520
set port_delay_min 50
set_input_delay -clock clk -max $port_delay_max $clk_inputs
set_input_delay -clock clk -min $port_delay_min $clk_inputs
set_output_delay -clock clk -max $port_delay_max $clk_outputs
set_output_delay -clock clk -min $port_delay_min $clk_outputs

# the node's scan and memory ports reach the pins with no logic between. make synth times them
# at the node with these budgets and sets ENF_NODE_PORTS_AT_NODE, because with input and output
# delays on all 300,000 of these bits the timer takes minutes where the rest takes seconds
if {![info exists ::env(ENF_NODE_PORTS_AT_NODE)]} {
  set_input_delay -clock clk -max $port_delay_max $node_inputs
  set_input_delay -clock clk -min $port_delay_min $node_inputs
  set_output_delay -clock clk -max $port_delay_max $node_outputs
  set_output_delay -clock clk -min $port_delay_min $node_outputs
}

# tap ports, tdo is launched on the falling edge and sampled by the host on the rising edge
set_input_delay -clock tck -max 4000 $tck_inputs
set_input_delay -clock tck -min 500 $tck_inputs
set_output_delay -clock tck -max 4000 $tck_outputs
set_output_delay -clock tck -min 500 $tck_outputs

# asynchronous inputs
set_input_delay -clock clk -max $port_delay_max $async_inputs
set_input_delay -clock clk -min $port_delay_min $async_inputs

# both resets assert asynchronously and are released through the reset synchronizer wrapper, and
# node_power_on passes two synchronizer flops in its node, so no path from these ports is timed
set_false_path -from $async_inputs

# tap crossings
set crossing_delay [expr {min([get_property [get_clocks clk] period],
  [get_property [get_clocks tck] period])}]
set tap_fifo u_tap_bridge.u_fifo
set pointer_sync_inputs [get_cells [list $tap_fifo.u_write_pointer_sync.stage_q* \
  $tap_fifo.u_read_pointer_sync.stage_q*]]
set fifo_entries [get_cells $tap_fifo.entry_q*]
set flag_sync_inputs [get_cells {u_tap_bridge.u_status_sync.stage_q*
  u_tap_bridge.u_tck_reset_core_sync.stage_q*}]

# the gray pointer bits are held to the smaller period so that two successive steps of a pointer
# cannot pass each other on the way to its synchronizer. A fifo word gets the same bound, because
# its read waits for the pointer that follows it. OpenSTA has no -datapath_only, so the hold check
# between the two clocks is removed by a false path of its own.
set_max_delay -ignore_clock_latency $crossing_delay -to $pointer_sync_inputs
set_max_delay -ignore_clock_latency $crossing_delay -from $fifo_entries -to [get_clocks clk]
set_false_path -hold -to $pointer_sync_inputs
set_false_path -hold -from $fifo_entries -to [get_clocks clk]

# the owner, core reset and tap reset flags are independent single bits, each read only after its
# synchronizer, so their delay is not bounded
set_false_path -to $flag_sync_inputs
