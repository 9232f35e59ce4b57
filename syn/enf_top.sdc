# clocks
create_clock -name clk -period 2604 [get_ports clk]
set tap_present [llength [get_ports -quiet tck]]
if {$tap_present} {
  create_clock -name tck -period 20000 [get_ports tck]
}

# tck and clk are unrelated. They are not declared asynchronous as a group, because that would
# override the maximum delays of the tap crossings, so each crossing is constrained on its own, and
# one left out is timed as a synchronous path, which fails make synth with a timer warning.

# the same file serves enf_top, its head (enf_head) and the layout pieces of the node, so every
# port that is not a clock, a tap port or an asynchronous input is a core-clock port
set tck_inputs [get_ports -quiet {tms tdi}]
set tck_outputs [get_ports -quiet {tdo tdo_en}]
set async_inputs [get_ports -quiet {trst_n node_power_on*}]
set other_patterns {clk tck tms tdi tdo tdo_en trst_n node_power_on*}

# the node's scan and memory ports reach the pins with no logic between. make synth times them
# at the node with the same budgets and sets ENF_NODE_PORTS_AT_NODE, because with input and output
# delays on all 300,000 of these bits the timer takes minutes where the rest takes seconds
if {[info exists ::env(ENF_NODE_PORTS_AT_NODE)]} {
  lappend other_patterns scan_so* mem_rdata* mem_desc* scan_si* scan_en* cg_en* mem_req* mem_repair*
}

proc enf_clk_ports {ports patterns} {
  set kept {}
  foreach port $ports {
    set name [get_full_name $port]
    set other 0
    foreach pattern $patterns {
      if {[string match $pattern $name]} {
        set other 1
        break
      }
    }
    if {!$other} {
      lappend kept $port
    }
  }
  return $kept
}
set clk_inputs [enf_clk_ports [all_inputs] $other_patterns]
set clk_outputs [enf_clk_ports [all_outputs] $other_patterns]

# core-clock ports
set port_delay_max 520
set port_delay_min 50

# the registers that launch and capture these ports outside a layout piece hang on the same
# balanced clock tree as its own, so the budgets count from the clock at one of its flops. A
# reference pin follows the propagated clock at every corner, while an ideal clock arrives at
# zero and would leave the whole insertion delay to hold repair at the fast corner. Before the
# clock tree the pin sees the ideal clock, so synthesis is timed as before.
set port_reference {}
foreach pin [all_registers -rise_clock clk -edge_triggered -clock_pins] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set port_reference $pin
    break
  }
}
if {$port_reference eq {}} {
  error "no flop of clk to take the port budget from"
}
set_input_delay -clock clk -reference_pin $port_reference -max $port_delay_max $clk_inputs
set_input_delay -clock clk -reference_pin $port_reference -min $port_delay_min $clk_inputs
set_output_delay -clock clk -reference_pin $port_reference -max $port_delay_max $clk_outputs
set_output_delay -clock clk -reference_pin $port_reference -min $port_delay_min $clk_outputs

# asynchronous inputs
# trst_n asserts asynchronously and is released through the reset synchronizer wrapper, and
# node_power_on passes two synchronizer flops in its node, so no path from these ports is timed
if {[llength $async_inputs]} {
  set_input_delay -clock clk -max $port_delay_max $async_inputs
  set_input_delay -clock clk -min $port_delay_min $async_inputs
  set_false_path -from $async_inputs
}

# rst_n is a core-clock input with the port budgets, because in the memory test and BIRA pieces it
# carries the partition reset, which is already synchronized. Where it is a raw reset, only its paths
# into the synchronizers that take it are false, so any other flop that it reaches keeps its recovery
# and removal checks.
set reset_port [get_ports -quiet rst_n]
set reset_sync_cells [get_cells -quiet {u_core_reset_sync.* u_head.u_core_reset_sync.*
  u_router.u_power_sync.* u_router.u_partition_reset_sync.*}]

# the names are matched quietly, so a design that holds a reset synchronizer must find the ones that
# rst_n feeds, or a renamed one would leave its raw reset timed unnoticed
if {[llength $reset_port] && [llength [get_cells -quiet *reset_sync.release_q*]] &&
  ![llength $reset_sync_cells]} {
  error "no reset synchronizer found for rst_n"
}
if {[llength $reset_port] && [llength $reset_sync_cells]} {
  set_false_path -from $reset_port -to $reset_sync_cells
}

if {$tap_present} {
  # tap ports, tdo is launched on the falling edge and sampled by the host on the rising edge
  set_input_delay -clock tck -max 4000 $tck_inputs
  set_input_delay -clock tck -min 500 $tck_inputs
  set_output_delay -clock tck -max 4000 $tck_outputs
  set_output_delay -clock tck -min 500 $tck_outputs

  # tap crossings
  set crossing_delay [expr {min([get_property [get_clocks clk] period],
    [get_property [get_clocks tck] period])}]
  # the head sits under u_head in enf_top and is the top of its own layout
  set head [expr {[llength [get_cells -quiet u_head.u_tap_bridge.*]] ? "u_head." : ""}]
  set tap_fifo ${head}u_tap_bridge.u_fifo
  set fifo_entries [get_cells $tap_fifo.entry_q*]

  # Each exception names the first stage of its synchronizer (capture_q) and the clock that
  # launches into it, so the paths between the stages of one clock keep their setup and hold
  # checks.
  set clk_pointer_capture [get_cells $tap_fifo.u_write_pointer_sync.capture_q*]
  set tck_pointer_capture [get_cells $tap_fifo.u_read_pointer_sync.capture_q*]
  set tck_flag_capture [get_cells ${head}u_tap_bridge.u_status_sync.capture_q*]
  set clk_flag_capture [get_cells ${head}u_tap_bridge.u_tck_reset_core_sync.capture_q*]

  # the gray pointer bits are held to the smaller period so that two successive steps of a pointer
  # cannot pass each other on the way to its synchronizer. A fifo word gets the same bound, because
  # its read waits for the pointer that follows it. OpenSTA has no -datapath_only, so the hold check
  # between the two clocks is removed by a false path of its own.
  set_max_delay -ignore_clock_latency $crossing_delay -from [get_clocks tck] -to $clk_pointer_capture
  set_max_delay -ignore_clock_latency $crossing_delay -from [get_clocks clk] -to $tck_pointer_capture
  set_max_delay -ignore_clock_latency $crossing_delay -from $fifo_entries -to [get_clocks clk]
  set_false_path -hold -from [get_clocks tck] -to $clk_pointer_capture
  set_false_path -hold -from [get_clocks clk] -to $tck_pointer_capture
  set_false_path -hold -from $fifo_entries -to [get_clocks clk]

  # the owner, core reset and tap reset flags are independent single bits, each read only after its
  # synchronizer, so their delay is not bounded
  set_false_path -from [get_clocks clk] -to $tck_flag_capture
  set_false_path -from [get_clocks tck] -to $clk_flag_capture

  # the core reset resets the tck-side synchronizer of the fifo write side asynchronously and is
  # released through its stages, so the recovery and removal checks from clk are not timed
  set_false_path -from [get_clocks clk] \
    -to [get_cells ${head}u_tap_bridge.u_write_reset_sync.release_q*]
}
