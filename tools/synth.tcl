# Synthesis at the slow corner

# Take the arguments and the platform folder
if {[llength $argv] != 5} {
  puts stderr "synth: expected TOP FILE_LIST SDC OUT_DIR THREADS, got '$argv'"
  exit 2
}
lassign $argv top file_list sdc_file out_dir threads

if {![info exists env(FLOW_HOME)] || $env(FLOW_HOME) eq ""} {
  puts stderr "synth: FLOW_HOME is not set"
  exit 2
}
set platform [file join $env(FLOW_HOME) platforms asap7]
set lib_dir [file join $platform lib NLDM]

# Read the file list, one source a line, relative to the list's folder
proc read_file_list {list_file} {
  set base [file dirname $list_file]
  set channel [open $list_file r]
  set files {}
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string index $line 0] eq "#"} {
      continue
    }
    lappend files [file join $base $line]
  }
  close $channel
  return $files
}

file mkdir $out_dir
set_thread_count $threads

# Load the slow-corner cells, then the RAM macros
puts "synth: reading the slow-corner libraries"
set cell_libs {}
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  lappend cell_libs [file join $lib_dir asap7sc7p5t_$group]
}
set macros {fakeram7_2048x39 fakeram7_256x32}
set macro_libs {}
foreach macro $macros {
  lappend macro_libs [file join $lib_dir $macro.lib]
}
foreach library [concat $cell_libs $macro_libs] {
  if {![file exists $library]} {
    puts stderr "synth: library $library is missing"
    exit 2
  }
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

# Collect the failing ends, one group per register or pin with indexes removed
puts "synth: grouping failing ends"
set macro_cells [get_cells -filter "is_macro==true"]
set ends [concat [all_registers -data_pins] [all_outputs] \
    [get_pins -of_objects $macro_cells -filter "direction==input"]]
set worst [dict create]
set count [dict create]
foreach end $ends {
  set slack [get_property $end slack_max]
  if {$slack >= 0} {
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
set group_file [open [file join $out_dir failing_groups.rpt] w]
puts $group_file "failing groups [llength $groups]"
foreach item $groups {
  lassign $item group slack end
  puts $group_file [format "group %s ends %d slack %.1f" $group [dict get $count $group] $slack]
}
close $group_file
set path_file [file join $out_dir failing_paths.rpt]
close [open $path_file w]
foreach item $groups {
  report_checks -to [lindex $item 2] >> $path_file
}
puts "synth: done"
