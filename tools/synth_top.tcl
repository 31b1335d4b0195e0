# usage: gatesyn tools/synth_top.tcl TOP FILE_LIST OUT_DIR THREADS LIBS DONT_USE SDC_FILES
lassign $argv top file_list out_dir threads libs dont_use sdc_files

# FILE LIST
# Reads a simulator-style list: nested -f lists, -I folders, +define+ macros and // comments.
set sources {}
set includes {}
set defines {HBV_RAM_MACROS}
proc read_list {path} {
  global sources includes defines
  set channel [open $path r]
  set words {}
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line {} line
    lappend words {*}$line
  }
  close $channel
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f"} {
      incr i
      read_list [lindex $words $i]
    } elseif {[string match -I* $word]} {
      lappend includes [string range $word 2 end]
    } elseif {[string match +define+* $word]} {
      lappend defines {*}[lrange [split $word +] 2 end]
    } elseif {$word ne ""} {
      lappend sources $word
    }
  }
}
read_list $file_list

# DESIGN
read_liberty -dont_use $dont_use {*}$libs
set options {}
foreach dir $includes { lappend options -include $dir }
foreach name $defines { if {$name ne ""} { lappend options -define $name } }
read_rtl -top $top {*}$options {*}$sources
set_reset_inputs rst_ni
set_design_rules -same_polarity
set_thread_count $threads
foreach sdc $sdc_files { read_sdc $sdc }

synthesize
write_netlist $out_dir/$top.v

# REPORTS
# Each line that the report parser reads starts with a tag of its own.
report_results
report_cell_usage

# Latest paths by the layout estimate, the same timing as FLOW-040.
puts "ESTIMATE"
report_estimate -path_count 4
puts "ESTIMATE DONE"

# Path groups by the first level of the hierarchy, registers of the top itself in "top". These
# slacks take ideal clocks and unbuffered nets, so they are lower than the layout estimate.
set groups [dict create]
foreach pin [all_registers -data_pins] {
  set name [get_full_name $pin]
  if {[regexp {^(u_[A-Za-z0-9_]+)[./]} $name -> unit]} {
    dict lappend groups $unit $pin
  } else {
    dict lappend groups top $pin
  }
}
foreach unit [lsort [dict keys $groups]] {
  puts "GROUP $unit registers [llength [dict get $groups $unit]]"
  report_checks -to [dict get $groups $unit] -format end
}
puts "GROUPS DONE"
