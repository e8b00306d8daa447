`verilator_config

// Bound checkers sample rst_n in disable iff, which Verilator counts as a synchronous use of the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'*"

// The reset synchronizer shifts its own stages as data before they reset other flops
lint_off -rule SYNCASYNCNET -file "*bw_reset_sync.sv"

// The reset stage of each unit shifts its flops as data in the same way
lint_off -rule SYNCASYNCNET -file "*bw_reset_stage.sv"

// An output left open as .port() is deliberate and visible at the instance
lint_off -rule PINCONNECTEMPTY

// Package constants are shared with the testbench and the register header, not only the RTL
lint_off -rule UNUSEDPARAM -file "*bw_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*bw_reg_pkg.sv"

// Checkers take whole ports and structs of the unit they watch and read only what their properties need
lint_off -rule UNUSEDSIGNAL -file "*/sva/*"

// The trigger matcher takes only the low bits of the trigger-latency register
lint_off -rule UNUSEDSIGNAL -file "*bw_tsb_top.sv" -match "*'cfg_trig_latency'*"


// Room in the ECC event queues is reserved before each read, so their ready is only read by the checker
lint_off -rule UNUSEDSIGNAL -file "*bw_buffer_mgr.sv" -match "*'ecc_in_ready'*"

// The write path encodes page data from both input entries before their select, so the selected word's data is not read
lint_off -rule UNUSEDSIGNAL -file "*bw_buffer_mgr.sv" -match "*'wr_in'*"

// The never-used push reads flags registered ahead, so the pages left and the room are only read by the checkers
lint_off -rule UNUSEDSIGNAL -file "*bw_buffer_mgr_free.sv" -match "*'fresh_left'*"
lint_off -rule UNUSEDSIGNAL -file "*bw_buffer_mgr_free.sv" -match "*'fresh_room'*"

// Admission control reads only the policy, thresholds and slice length of the set it is shown
lint_off -rule UNUSEDSIGNAL -file "*bw_admission.sv" -match "*'st_adm_set'*"
// The router's window count, head valid bits and classify stage valid bits are read only by its checker
lint_off -rule UNUSEDSIGNAL -file "*bw_hit_router.sv" -match "*'window_rtr_count'*"
lint_off -rule UNUSEDSIGNAL -file "*bw_hit_router.sv" -match "*'heads_rtr_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*bw_hit_router.sv" -match "*'stages_rtr_valid_s3'*"
