set signoff_file $::env(REPORTS_DIR)/6_signoff.rpt
set paths_file $::env(REPORTS_DIR)/6_signoff_paths.rpt
write_sdc -no_timestamp $::env(REPORTS_DIR)/6_signoff.sdc
set channel [open $signoff_file w]
close $channel
set channel [open $paths_file w]
close $channel

# slack per corner
# Timing is brought up to date into the log first, so that library warnings stay out of the report.
report_worst_slack -max
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set channel [open $signoff_file a]
    puts $channel "corner $corner $check"
    close $channel
    report_checks -path_delay $delay -corner $corner -format slack_only -digits 1 >> $signoff_file
    report_checks -path_delay $delay -corner $corner -group_path_count 10 -format summary >> $paths_file
  }
}

# routed nets
set block [ord::get_db_block]
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}

# area
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set cell_area [rsz::design_area]
set instances [llength [$block getInsts]]

set channel [open $signoff_file a]
puts $channel "nets $signal_nets"
puts $channel "unrouted $unrouted_nets"
puts $channel "instances $instances"
puts $channel [format "core_area %.1f" $core_area]
puts $channel [format "cell_area %.1f" [expr {$cell_area * 1e12}]]
puts $channel [format "utilization %.1f" [expr {100.0 * $cell_area * 1e12 / $core_area}]]
close $channel
