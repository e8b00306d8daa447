# Unit synthesis for layout

# Take the arguments and the platform folder
source [file join [file dirname [info script]] synth_common.tcl]
set platform [synth_setup unit_synth $argv]
lassign $argv top file_list sdc_file out_dir threads
set lib_dir [file join $platform lib NLDM]

file mkdir $out_dir
set_thread_count $threads

# Load the slow-corner cells
puts "unit_synth: reading the slow-corner libraries"
set cell_libs [slow_cell_libraries unit_synth $lib_dir]
set macros {fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64}
set macro_libs {}
foreach macro $macros {
  set library [file join $lib_dir $macro.lib]
  if {![file exists $library]} {
    puts stderr "unit_synth: library $library is missing"
    exit 2
  }
  lappend macro_libs $library
}
read_liberty {*}$cell_libs

# Load the RAM macros that bw_ram_1p and bw_ram_2p place, which stay black boxes
read_liberty {*}$macro_libs

# Keep the cells the platform keeps out of its own flow
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Give the wire estimate the platform's layers and RC values
read_lef [file join $platform lef asap7_tech_1x_201209.lef] \
    [file join $platform lef asap7sc7p5t_28_R_1x_220121a.lef] \
    {*}[lmap macro $macros {file join $platform lef $macro.lef}]
flow_source [file join $platform setRC.tcl]

# Registers keep the polarity of the RTL, so the equivalence check can pair them
set_design_rules -same_polarity

# Read the unit and its constraints
puts "unit_synth: reading $top from [file tail $file_list]"
read_rtl -top $top -ignore_assertions {*}[read_file_list $file_list]
read_sdc $sdc_file

# Resets are unbuffered until placement, so only their layout is timed
foreach reset_port {rst_n presetn} {
  if {[llength [get_ports -quiet $reset_port]] > 0} {
    set_false_path -from [get_ports $reset_port]
  }
}

puts "unit_synth: synthesizing $top"
synthesize -effort medium -stages [file join $out_dir stages]

# Write the netlist and the reports
puts "unit_synth: writing $out_dir/$top.v"
write_netlist [file join $out_dir $top.v]
report_results > [file join $out_dir results.rpt]
report_design_area > [file join $out_dir area.rpt]
report_worst_slack -max > [file join $out_dir worst_slack.rpt]
report_estimate -path_count 4 > [file join $out_dir estimate.rpt]
puts "unit_synth: done"
