# the port budget is set against the ideal clock, so a register fed straight from an input port
# needs delay cells worth the clock tree's insertion delay at the fast corner. A piece with many
# such registers needs more of them than the flow's cap of a fifth of its cells allows.
repair_timing_helper -max_buffer_percent 100

set result [catch { detailed_placement } message]
if { $result != 0 } {
  error "detailed placement after the repair failed: $message"
}
check_placement -verbose
