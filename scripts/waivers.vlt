`verilator_config
// Assertions sample rst_n in disable iff, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET
// Package helper functions take the whole configuration struct and read a few fields
lint_off -rule UNUSEDSIGNAL -file "*/qps_pkg.sv"
// Package constants are shared by units that do not all use each one
lint_off -rule UNUSEDPARAM -file "*/qps_pkg.sv"
// The upstream port has no link_disable or hot_reset pin, so index 0 of these per-port vectors is unused
lint_off -rule UNUSEDSIGNAL -file "*/qps_switch.sv" -match "*'link_disable'*"
lint_off -rule UNUSEDSIGNAL -file "*/qps_switch.sv" -match "*'hot_reset'*"
