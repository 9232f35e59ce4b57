`verilator_config

// the package holds constants for every unit, and each build uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/enf_pkg.sv"

// a reset synchronizer clocks its second stage from the first and drives asynchronous resets with it
lint_off -rule SYNCASYNCNET -file "*rtl/enf_reset_sync.sv" -match "*release_q*"

// the partition and tck reset synchronizers release no logic that reads the reset as data
lint_off -rule PINCONNECTEMPTY -file "*rtl/enf_ring_router.sv" -match "*'rst_released'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/enf_tap_bridge.sv" -match "*'rst_released'*"

// top-level inputs and unit outputs read only by units not yet built
// tap bridge
lint_off -rule UNUSEDSIGNAL -file "*rtl/enf_top.sv" -match "*: 'tck'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/enf_top.sv" -match "*: 'trst_n'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/enf_top.sv" -match "*: 'tms'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/enf_top.sv" -match "*: 'tdi'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/enf_top.sv" -match "*: 'ingress_tap_ready'"

// axi4-stream port
lint_off -rule UNUSEDSIGNAL -file "*rtl/enf_top.sv" -match "*: 'axis_in_t*'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/enf_top.sv" -match "*: 'axis_out_tready'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/enf_top.sv" -match "*: 'ingress_axis_ready'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/enf_top.sv" -match "*: 'egress_axis_word'"

// register block and test scheduler
lint_off -rule UNUSEDSIGNAL -file "*rtl/enf_top.sv" -match "*: 'apb_p*'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/enf_top.sv" -match "*: 'ingress_regs_owner'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/enf_top.sv" -match "*: 'ingress_regs_errors'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/enf_top.sv" -match "*: 'node_sched_request'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/enf_top.sv" -match "*: 'node_regs_irq'"

// fuse and repair distributor
lint_off -rule UNUSEDSIGNAL -file "*rtl/enf_top.sv" -match "*: 'fuse_read_*'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/enf_top.sv" -match "*: 'ingress_fuse_command'"

// repair analysis: slot accessors and word formatters take a whole register and read some of
// its fields, and the package serves every repair unit
lint_off -rule UNUSEDPARAM -file "*rtl/enf_bira_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/enf_bira_pkg.sv" -match "*'register'*"

// every build reads the tap bridge package, and only a top that places the bridge uses it
lint_off -rule UNUSEDPARAM -file "*rtl/enf_tap_pkg.sv"

// memory-test package, constants shared with the checkers and unused until the node instantiates the engine
lint_off -rule UNUSEDPARAM -file "*rtl/enf_mbist_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/enf_bira_pkg.sv" -match "*'state'*"

// fuse and repair distributor package, builds without the bira leave out analyze and burn
lint_off -rule UNUSEDPARAM -file "*rtl/enf_fuse_pkg.sv"
