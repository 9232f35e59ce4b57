foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_liberty $::env(NODE_MODEL)
read_verilog $::env(TOP_NETLIST)
link_design enf_top
read_sdc $::env(SDC_FILE)

# the reset nets are unbuffered before placement, so recovery and removal are not timed here. make
# pnr times them in each piece, after its reset tree is built.
set_false_path -to [get_pins -hierarchical -quiet */RESETN]
set_false_path -to [get_pins -hierarchical -quiet */SETN]
check_setup -verbose -no_clock -loops

puts "section cells"
puts "cells top [llength [get_cells -hierarchical -quiet *]]"

puts "section slack"
foreach clock {clk tck} {
  set paths [find_timing_paths -path_group $clock -path_delay max -sort_by_slack \
    -group_path_count 100000 -endpoint_path_count 1 -slack_max 0]
  set total 0.0
  foreach path $paths {
    set total [expr {$total + [get_property $path slack]}]
  }
  set worst_paths [find_timing_paths -path_group $clock -path_delay max -group_path_count 1]
  if {![llength $worst_paths]} {
    error "no timed path in $clock"
  }
  set worst [get_property [lindex $worst_paths 0] slack]
  puts "clock $clock wns $worst tns $total failing_endpoints [llength $paths]"
}

# the tap crossings under a maximum delay form a path group of their own
set crossing_group [list {path delay}]
set paths [find_timing_paths -path_group $crossing_group -path_delay max -sort_by_slack \
  -group_path_count 100000 -endpoint_path_count 1]
if {![llength $paths]} {
  error "no timed path under a maximum delay"
}
set failing 0
foreach path $paths {
  if {[get_property $path slack] < 0} {
    incr failing
  }
}
set worst [get_property [lindex $paths 0] slack]
puts "crossing wns $worst endpoints [llength $paths] failing_endpoints $failing"

puts "section paths"
report_checks -path_delay max -group_path_count 20 -format end
report_checks -path_delay max -group_path_count 3 -digits 0
puts "section end"
