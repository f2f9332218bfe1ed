# Timing, constraints and wiring of the final layout, for scripts/check_layout.py

set report_file $::env(REPORTS_DIR)/6_layout.rpt
set handle [open $report_file w]

# timing per corner
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set worst [sta::worst_slack_scene $scene $min_max]
    set total [sta::total_negative_slack_scene_cmd $scene $min_max]
    puts $handle [format "slack %s %s worst %.2f total %.2f" $corner $check \
      [sta::time_sta_ui $worst] [sta::time_sta_ui $total]]
  }
}

# clocks
foreach clock [all_clocks] {
  set sources [lmap source [get_property $clock sources] { get_full_name $source }]
  puts $handle [format "clock %s period %.2f sources %s propagated %d" [get_full_name $clock] \
    [get_property $clock period] [join $sources ,] [get_property $clock is_propagated]]
}

# Port delays and exceptions are read back from the constraints as the timer holds them, so that a
# port with only a min or only a max delay, or with one delay for both, is seen.
set sdc_file $::env(OBJECTS_DIR)/6_layout.sdc
write_sdc $sdc_file
set stream [open $sdc_file]
set sdc_text [string map [list "\\\n" " "] [read $stream]]
close $stream
set exception_commands {
  set_false_path set_multicycle_path set_max_delay set_min_delay set_disable_timing
  set_case_analysis set_logic_zero set_logic_one set_logic_dc set_clock_groups set_clock_sense
  set_timing_derate
}
set exceptions {}
foreach line [split $sdc_text \n] {
  set line [regsub -all {\s+} [string trim $line] " "]
  set command [lindex [split $line] 0]
  if {$command in $exception_commands} {
    lappend exceptions $line
  } elseif {$command in {set_input_delay set_output_delay}
            && [regexp {\[get_ports (?:\{([^\}]+)\}|([^\s\]]+))\]$} $line -> braced plain]} {
    set words [split $line]
    set value [lindex $words 1]
    set min_maxes [lsearch -all -inline -regexp $words {^-(min|max)$}]
    set edges [lsearch -all -inline -regexp $words {^-(rise|fall)$}]
    foreach port [split "$braced$plain"] {
      foreach min_max [expr {$min_maxes eq "" ? {-min -max} : $min_maxes}] {
        foreach edge [expr {$edges eq "" ? {-rise -fall} : $edges}] {
          lappend delay($port,$min_max) $value
          set edge_seen($port,$min_max,$edge) 1
        }
      }
    }
  }
}

# delays of each data port
foreach {direction ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
  set missing(-max) 0
  set missing(-min) 0
  set unseparated 0
  set values(-max) {}
  set values(-min) {}
  foreach port $ports {
    set name [get_full_name $port]
    set complete 1
    foreach min_max {-max -min} {
      if {[info exists edge_seen($name,$min_max,-rise)]
          && [info exists edge_seen($name,$min_max,-fall)]} {
        lappend values($min_max) {*}$delay($name,$min_max)
      } else {
        incr missing($min_max)
        set complete 0
      }
    }
    if {$complete && [tcl::mathfunc::max {*}$delay($name,-min)]
        >= [tcl::mathfunc::min {*}$delay($name,-max)]} {
      incr unseparated
    }
  }
  set ranges {}
  foreach min_max {-max -min} {
    if {$values($min_max) eq ""} {
      lappend ranges none none
    } else {
      lappend ranges [format %.2f [tcl::mathfunc::min {*}$values($min_max)]] \
        [format %.2f [tcl::mathfunc::max {*}$values($min_max)]]
    }
  }
  set form "ports %s %d missing_max %d missing_min %d unseparated %d max %s %s min %s %s"
  puts $handle [format $form $direction [llength $ports] $missing(-max) $missing(-min) \
    $unseparated {*}$ranges]
}

# exceptions
puts $handle "exceptions [llength $exceptions]"
foreach exception $exceptions {
  puts $handle "exception $exception"
}

# endpoints and clock pins left out of timing
foreach gap {unconstrained_endpoints no_clock multiple_clock loops generated_clocks} {
  with_output_to_variable text { set clean [check_setup -$gap] }
  set count [expr {$clean eq "1" && [string trim $text] eq "" ? 0 : -1}]
  regexp {There (?:is|are) (\d+)} $text -> count
  puts $handle "untimed $gap $count"
}

# Parasitics must come from the extraction of this layout. A driver without loads needs none.
set spef $::env(RESULTS_DIR)/6_final.spef
set extracted [expr {[file exists $spef]
  && [file mtime $spef] >= [file mtime $::env(RESULTS_DIR)/6_final.odb]}]
with_output_to_variable text { report_parasitic_annotation -report_unannotated }
set without(unannotated) none
set without(partial) none
set kind unannotated
foreach line [split $text \n] {
  set name [string trim $line]
  if {[regexp {^Found \d+ (partially )?unannotated} $name -> partial]} {
    set kind [expr {$partial eq "" ? "unannotated" : "partial"}]
    set without($kind) 0
    continue
  }
  if {$name eq ""} {
    continue
  }
  set pin [sta::find_pin $name]
  if {$pin eq "NULL"} {
    incr without($kind)
    continue
  }
  set net [$pin net]
  if {$net eq "NULL" && [$pin is_top_level_port]} {
    set net [[$pin term] net]
  }
  if {$net eq "NULL"} {
    continue
  }
  foreach other [sta::net_connected_pins_sorted $net] {
    if {[$other is_load]} {
      incr without($kind)
      break
    }
  }
}
puts $handle [format "parasitics extracted %d unannotated %s partial %s" $extracted \
  $without(unannotated) $without(partial)]

# A net with two or more pins and no wire was left unrouted.
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  incr signal_nets
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
    puts $handle "unrouted_net [$net getName]"
  }
}
puts $handle "nets $signal_nets unrouted $unrouted"

# size
set block [ord::get_db_block]
set area 0.0
set cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP}} {
    continue
  }
  incr cells
  set area [expr {$area + [$master getWidth] * [$master getHeight]}]
}
set dbu [$block getDbUnitsPerMicron]
puts $handle [format "cells %d area %.1f" $cells [expr {$area / $dbu / $dbu}]]
close $handle
