# WORST SLACK AT EACH CORNER
set signoff_report $::env(REPORTS_DIR)/6_signoff.rpt
set channel [open $signoff_report w]
close $channel

foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set channel [open $signoff_report a]
    puts $channel "SLACK $corner $delay"
    close $channel
    report_checks -path_delay $delay -corner $corner -group_path_count 1 -format end \
      >> $signoff_report
  }
}

# UNROUTED NETS
# A signal net with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set channel [open $signoff_report a]
puts $channel "UNROUTED $unrouted"
close $channel
