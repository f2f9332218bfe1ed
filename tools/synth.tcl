# Synthesis of one build at the slow corner, with the SRAM macros as library cells
lassign $argv top sdc out_dir rtl_list build_list

proc read_file_list {path} {
  set words {}
  set dir [file dirname $path]
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq ""} { continue }
    if {[regexp {^-F\s+(\S+)$} $line -> nested]} {
      lappend words {*}[read_file_list [file join $dir $nested]]
    } elseif {[string match "-*" $line]} {
      lappend words $line
    } else {
      lappend words [file join $dir $line]
    }
  }
  close $handle
  return $words
}

proc fail {message} {
  puts stderr "synthesis failed: $message"
  exit 1
}

# libraries, macros last because the first sets the time unit
foreach lib $::env(SYNTH_LIBS) {
  if {![file exists $lib]} { fail "no Liberty file $lib" }
  read_liberty $lib
}
set_dont_use $::env(SYNTH_DONT_USE)

# design
set files {}
set parameters {}
foreach word [concat [read_file_list $rtl_list] [read_file_list $build_list]] {
  if {[regexp {^-G(\w+=\S+)$} $word -> assignment]} {
    lappend parameters -parameter $assignment
  } elseif {[string match "-*" $word]} {
    fail "unexpected option $word in a file list"
  } else {
    lappend files $word
  }
}

read_rtl -top $top {*}$parameters {*}$files
set_reset_inputs i_rst_n

# The in-flight queue and the dictionary need several reads a cycle, so they stay in flops although
# they are over 4,096 bits. memories.rpt lists every array built this way.
set_memory_limit 16384

# Keep every register in its written polarity so that the equivalence check can pair them.
set_design_rules -same_polarity
set_thread_count $::env(SYNTH_THREADS)
read_sdc $sdc

# SYNTH_STAGES names a folder for the inner stages that guide the equivalence check.
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  synthesize -stages $::env(SYNTH_STAGES)
} else {
  synthesize
}

# reports
file mkdir $out_dir
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_design_area > $out_dir/area.rpt
report_memories > $out_dir/memories.rpt
report_checks -path_delay max -path_count 10 -as_given > $out_dir/timing.rpt
report_worst_slack -max -as_given > $out_dir/slack.rpt
# every endpoint that the execute redirect reaches, one a line
report_checks -from [get_ports i_exe_redirect] -path_count 1000000 -format end -as_given \
  > $out_dir/redirect.rpt
write_netlist $out_dir/$top.v

foreach report {results cells area timing slack redirect} {
  if {[file size $out_dir/$report.rpt] == 0} { fail "empty report $report.rpt" }
}

# summary
set slack [worst_slack -max -as_given]
if {$slack >= 1e29} { fail "no path was timed" }

set handle [open $out_dir/cells.rpt]
set cell_lines [split [read $handle] "\n"]
close $handle
set cells ""
set macros {}
foreach line $cell_lines {
  if {$cells eq "" && [regexp {^\s*(\d+)\s+([\d.]+)\s+cells$} $line -> count area]} {
    set cells $count
  }
  if {[regexp {^\s*(\d+)\s+[\d.]+\s+(fake\w+)$} $line -> count macro]} {
    lappend macros "$count x $macro"
  }
}
if {$cells eq ""} { fail "no cell count in cells.rpt" }

# The execute redirect must reach no dictionary flop, so a swap's exchange is loaded from registers
# alone.
set handle [open $out_dir/redirect.rpt]
set redirect_lines [split [read $handle] "\n"]
close $handle
set redirect_ends [llength [lsearch -all -regexp $redirect_lines {^Endpoint }]]
if {$redirect_ends == 0} { fail "no endpoint of i_exe_redirect in redirect.rpt" }
set dictionary_ends [lsearch -all -inline -regexp $redirect_lines {^Endpoint u_decomp\.g_dict\.}]
if {[llength $dictionary_ends] > 0} {
  fail "i_exe_redirect reaches the dictionary: [lindex $dictionary_ends 0]"
}

set handle [open $out_dir/memories.rpt]
set flop_arrays [llength [lsearch -all -inline -regexp [split [read $handle] "\n"] {^[^#\s]}]]
close $handle

set summary [join [list \
  "design        $top" \
  "period        [expr {[get_property [get_clocks *] period]}] ps" \
  "cells         $cells" \
  "area          [format %.1f $area] um2" \
  "macros        [expr {[llength $macros] ? [join $macros ", "] : "none"}]" \
  "flop memories $flop_arrays (memories.rpt)" \
  "worst setup   [format %.1f $slack] ps" \
  "redirect      $redirect_ends endpoints, none in the dictionary"] "\n"]
set handle [open $out_dir/summary.txt w]
puts $handle $summary
close $handle
puts $summary

# The equivalence run goes on past a negative slack, since a missed clock does not change what it proves.
if {$slack < 0 && !([info exists ::env(SYNTH_SLACK_INFO)] && $::env(SYNTH_SLACK_INFO))} {
  fail "setup slack is negative; see timing.rpt"
}
