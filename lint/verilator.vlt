`verilator_config

// Bound checkers sample rst_n in disable iff, which Verilator counts as a synchronous use of the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'*"

// The reset synchronizer shifts its own stages as data before they reset other flops
lint_off -rule SYNCASYNCNET -file "*bw_reset_sync.sv"

// An output left open as .port() is deliberate and visible at the instance
lint_off -rule PINCONNECTEMPTY

// Package constants are shared with the testbench and the register header, not only the RTL
lint_off -rule UNUSEDPARAM -file "*bw_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*bw_reg_pkg.sv"

// Checkers take whole ports and structs of the unit they watch and read only what their properties need
lint_off -rule UNUSEDSIGNAL -file "*/sva/*"

// Link activity, link times and the timeout and trigger-latency settings are for the watermark tracker and trigger matcher, which are not built yet
lint_off -rule UNUSEDSIGNAL -file "*bw_tsb_top.sv" -match "*'rx_wm_activity'*"
lint_off -rule UNUSEDSIGNAL -file "*bw_tsb_top.sv" -match "*'rtr_wm_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*bw_tsb_top.sv" -match "*'rtr_wm_time'*"
lint_off -rule UNUSEDSIGNAL -file "*bw_tsb_top.sv" -match "*'cfg_wm_link_timeout'*"
lint_off -rule UNUSEDSIGNAL -file "*bw_tsb_top.sv" -match "*'cfg_trig_latency'*"

// Room in the ECC event queues is reserved before each read, so their ready is only read by the checker
lint_off -rule UNUSEDSIGNAL -file "*bw_buffer_mgr.sv" -match "*'ecc_in_ready'*"

