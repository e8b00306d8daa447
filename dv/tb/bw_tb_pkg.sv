// Top-level testbench package

package bw_tb_pkg;
  import bw_pkg::*;

  `include "bw_tb_util.svh"
  `include "bw_ref_model.svh"
  `include "bw_fe_model.svh"
  `include "bw_run_control.svh"
  `include "bw_uplink_model.svh"
  `include "bw_timing_model.svh"
  `include "bw_event_model.svh"
  `include "bw_env.svh"
  `include "bw_adm_model.svh"
  `include "bw_trig_env.svh"
  `include "bw_dispatch_monitor.svh"
endpackage
