foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NODE_NETLIST)
link_design enf_node

# the node is timed on its own for its internal paths, and its port timing goes into a model
# that the top uses for each of its ring positions
create_clock -name clk -period $::env(CLOCK_PERIOD) [get_ports clk]

# the node's rst_n reaches only reset synchronizers in its always-on part, which release every flop
# of the node, and node_power_on passes two synchronizer flops, so neither port starts a timed path.
# The core reset from the head is a raw reset into those synchronizers and stays untimed in the top.
set_false_path -from [get_ports {rst_n node_power_on}]

# the reset nets are unbuffered before placement, so recovery and removal are not timed here. make
# pnr times them in each piece, after its reset tree is built.
set_false_path -to [get_pins -hierarchical -quiet */RESETN]
set_false_path -to [get_pins -hierarchical -quiet */SETN]
check_setup -verbose -no_clock -loops

write_timing_model -library_name enf_node_model -cell_name enf_node $::env(NODE_MODEL)
puts "section model"

# these ports reach the top's pins with no logic between, so they take the top's port budgets
# here and are left out of the top run
set partition_inputs [get_ports {scan_so* mem_rdata* mem_desc*}]
set partition_outputs [get_ports {scan_si* scan_en cg_en mem_req* mem_repair*}]
set_input_delay -clock clk -max $::env(PORT_DELAY_MAX) $partition_inputs
set_input_delay -clock clk -min $::env(PORT_DELAY_MIN) $partition_inputs
set_output_delay -clock clk -max $::env(PORT_DELAY_MAX) $partition_outputs
set_output_delay -clock clk -min $::env(PORT_DELAY_MIN) $partition_outputs

puts "section node"
puts "node cells [llength [get_cells -hierarchical -quiet *]]"
set paths [find_timing_paths -path_delay max -sort_by_slack -group_path_count 100000 \
  -endpoint_path_count 1 -slack_max 0]
set total 0.0
foreach path $paths {
  set total [expr {$total + [get_property $path slack]}]
}
set worst_paths [find_timing_paths -path_delay max -group_path_count 1]
if {![llength $worst_paths]} {
  error "no timed path in the node"
}
set worst [get_property [lindex $worst_paths 0] slack]
puts "node clk wns $worst tns $total failing_endpoints [llength $paths]"

puts "section paths"
report_checks -path_delay max -group_path_count 10 -format end
report_checks -path_delay max -group_path_count 3 -digits 0
puts "section end"
