set top $env(SYNTH_TOP)
set out $env(SYNTH_OUT)

proc read_file_list {path} {
  set includes {}
  set sources {}
  set channel [open $path]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[regexp {^\+incdir\+(.*)$} $line -> dirs]} {
      foreach dir [split [string trimright $dirs +] +] {
        lappend includes $dir
      }
    } else {
      lappend sources $line
    }
  }
  close $channel
  return [list $includes $sources]
}

# libraries
read_liberty -dont_use $env(SYNTH_DONT_USE) {*}$env(SYNTH_LIBS)
read_lef {*}$env(SYNTH_LEFS)

# design
lassign [read_file_list $env(SYNTH_FILES)] includes sources
set options [list -top $top -empty_blackboxes]
foreach dir $includes {
  lappend options -include $dir
}
foreach parameter $env(SYNTH_PARAMS) {
  lappend options -parameter $parameter
}
if {[info exists env(SYNTH_BOXES)]} {
  foreach module $env(SYNTH_BOXES) {
    lappend options -blackbox $module
  }
}
read_rtl {*}$options $env(SYNTH_BLACKBOXES) {*}$sources

set_memory_limit $env(SYNTH_MEMORY_BITS)
set_reset_inputs rst_ni
set_design_rules -same_polarity
set_thread_count $env(SYNTH_THREADS)

read_sdc $env(SYNTH_SDC)
if {[info exists env(SYNTH_STAGES)] && $env(SYNTH_STAGES) ne ""} {
  synthesize -stages $env(SYNTH_STAGES)
} else {
  synthesize
}

# results
write_netlist $out/$top.v
report_results > $out/results.rpt
report_memories > $out/memories.rpt
report_cell_usage > $out/area.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_checks -path_count 100 -format end > $out/endpoints.rpt
report_checks -path_count 10 > $out/paths.rpt

# latch check
set terms {}
foreach pattern $env(SYNTH_LATCH_CELLS) {
  lappend terms "ref_name =~ $pattern"
}
set latches [get_cells -quiet -hierarchical -filter [join $terms " || "] *]
if {[llength $latches] > 0} {
  puts "synth: [llength $latches] latch cells, first [get_full_name [lindex $latches 0]]"
  exit 1
}
