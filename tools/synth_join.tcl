set out $env(SYNTH_OUT)

# libraries
read_liberty {*}$env(SYNTH_LIBS)
read_lef {*}$env(SYNTH_LEFS)

# the top level and the unit netlists, timed as written
foreach netlist $env(SYNTH_NETLISTS) {
  read_verilog $netlist
}
link_design -as_written acb_top
read_sdc $env(SYNTH_SDC)

# results
report_results > $out/results.rpt
report_checks -path_count 2000 -format end > $out/endpoints.rpt

# the three worst paths between distinct registers, bits of one word counted once
set channel [open $out/endpoints.rpt]
set seen {}
set worst {}
foreach line [split [read $channel] "\n"] {
  if {![regexp {^Endpoint (\S+), slack \S+, from (\S+)$} $line -> end start]} {
    continue
  }
  regsub -all {\[[0-9]+\]|\$\S*} "$start $end" {} pair
  if {[lsearch -exact $seen $pair] < 0 && [llength $worst] < 3} {
    lappend seen $pair
    lappend worst [list $start $end]
  }
}
close $channel
file delete $out/paths.rpt
proc pin_or_port {name} {
  set pins [get_pins -quiet $name]
  if {[llength $pins] == 0} {
    return [get_ports $name]
  }
  return $pins
}
foreach path $worst {
  lassign $path start end
  report_checks -from [pin_or_port $start] -to [pin_or_port $end] >> $out/paths.rpt
}
