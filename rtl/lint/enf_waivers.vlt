`verilator_config

// a reset synchronizer clocks its second stage from the first and drives asynchronous resets with it
lint_off -rule SYNCASYNCNET -file "*rtl/enf_reset_sync.sv" -match "*release_q*"

// the partition, always-on and tck reset synchronizers release no logic that reads the reset as data
lint_off -rule PINCONNECTEMPTY -file "*rtl/enf_ring_router.sv" -match "*'rst_released'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/enf_node_aon.sv" -match "*'rst_released'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/enf_tap_bridge.sv" -match "*'rst_released'*"

// slot accessors and word formatters take a whole repair register and read some of its fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/enf_bira_pkg.sv" -match "*'register'*"

