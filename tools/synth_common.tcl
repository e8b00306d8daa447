# Synthesis setup shared by the whole-top and unit scripts

# Check the arguments and find the platform folder
proc synth_setup {script argv} {
  global env
  if {[llength $argv] != 5} {
    puts stderr "$script: expected TOP FILE_LIST SDC OUT_DIR THREADS, got '$argv'"
    exit 2
  }
  if {![info exists env(FLOW_HOME)] || $env(FLOW_HOME) eq ""} {
    puts stderr "$script: FLOW_HOME is not set"
    exit 2
  }
  return [file join $env(FLOW_HOME) platforms asap7]
}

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

# List the slow-corner RVT cell libraries, and stop if one is missing
proc slow_cell_libraries {script lib_dir} {
  set cell_libs {}
  foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
                 OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
                 SIMPLE_RVT_SS_nldm_211120.lib.gz} {
    set library [file join $lib_dir asap7sc7p5t_$group]
    if {![file exists $library]} {
      puts stderr "$script: library $library is missing"
      exit 2
    }
    lappend cell_libs $library
  }
  return $cell_libs
}
