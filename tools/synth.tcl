# Synthesis at the slow corner

# Take the arguments and the platform folder
source [file join [file dirname [info script]] synth_common.tcl]
set platform [synth_setup synth $argv]
lassign $argv top file_list sdc_file out_dir threads
set lib_dir [file join $platform lib NLDM]

file mkdir $out_dir
set_thread_count $threads

# Load the slow-corner cells, then the RAM macros
puts "synth: reading the slow-corner libraries"
set cell_libs [slow_cell_libraries synth $lib_dir]
set macros {fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64}
set macro_libs {}
foreach macro $macros {
  set library [file join $lib_dir $macro.lib]
  if {![file exists $library]} {
    puts stderr "synth: library $library is missing"
    exit 2
  }
  lappend macro_libs $library
}
read_liberty {*}$cell_libs
read_liberty {*}$macro_libs

# Keep the cells the platform keeps out of its own flow
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Give the wire estimate the platform's layers and RC values
read_lef [file join $platform lef asap7_tech_1x_201209.lef] \
    [file join $platform lef asap7sc7p5t_28_R_1x_220121a.lef] \
    {*}[lmap macro $macros {file join $platform lef $macro.lef}]
flow_source [file join $platform setRC.tcl]

# Read the design with the macros as black boxes from their Liberty cells
puts "synth: reading [file tail $file_list]"
read_rtl -top $top -ignore_assertions {*}[read_file_list $file_list]
read_sdc $sdc_file

# Synthesize against the clock of the constraints
puts "synth: synthesizing $top"
synthesize -effort medium

# Write the netlist and the reports
puts "synth: writing reports to $out_dir"
write_netlist [file join $out_dir $top.v]
report_results > [file join $out_dir results.rpt]
report_design_area > [file join $out_dir area.rpt]
report_cell_usage > [file join $out_dir cells.rpt]
report_memories > [file join $out_dir memories.rpt]
report_worst_slack -max > [file join $out_dir worst_slack.rpt]
report_tns -max > [file join $out_dir tns.rpt]
report_estimate -path_count 4 > [file join $out_dir estimate.rpt]

# Collect every end within the margin of the clock, one group per register or pin with
# indexes removed. Groups that meet the clock are kept too, so the summary shows the whole
# near-critical set and not only what fails in this run.
set margin 50
puts "synth: grouping ends within $margin ps of the clock"
set macro_cells [get_cells -filter "is_macro==true"]
set ends [concat [all_registers -data_pins] [all_outputs] \
    [get_pins -of_objects $macro_cells -filter "direction==input"]]
set worst [dict create]
set count [dict create]
foreach end $ends {
  set slack [get_property $end slack_max]
  if {$slack >= $margin} {
    continue
  }
  set name [get_full_name $end]
  regsub -all {\[[0-9]+\]} $name {[*]} group
  regsub {\$_[A-Z0-9_]+} $group {} group
  dict incr count $group
  if {![dict exists $worst $group] || $slack < [lindex [dict get $worst $group] 0]} {
    dict set worst $group [list $slack $end]
  }
}

# Write one line per group and the full worst path of each
set groups [lsort -real -index 1 [lmap {group entry} $worst {list $group [lindex $entry 0] [lindex $entry 1]}]]
set group_file [open [file join $out_dir critical_groups.rpt] w]
puts $group_file "margin $margin"
puts $group_file "critical groups [llength $groups]"
foreach item $groups {
  lassign $item group slack end
  puts $group_file [format "group %s ends %d slack %.1f" $group [dict get $count $group] $slack]
}
close $group_file
set path_file [file join $out_dir critical_paths.rpt]
close [open $path_file w]
foreach item $groups {
  report_checks -to [lindex $item 2] >> $path_file
}
puts "synth: done"
