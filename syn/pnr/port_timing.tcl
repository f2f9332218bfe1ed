# Arrival and required times at the pins of each unit in the synthesized full design, and the
# crossings between units

proc finite {value} {
  return [expr {[string is double -strict $value] && abs($value) < 1e29}]
}

proc fail {message} {
  puts stderr "port timing: $message"
  exit 1
}

foreach lib $::env(PORT_TIMING_LIBS) {
  read_liberty $lib
}
read_verilog $::env(PORT_TIMING_NETLIST)
link_design $::env(PORT_TIMING_TOP)
read_sdc $::env(PORT_TIMING_SDC)

# Each net gets the wire load per sink that synthesis times with before layout, so that the times
# here agree with its report. It goes on the driver's own net, once for the whole net.
set wire_per_sink $::env(PORT_TIMING_WIRE_PER_SINK)
foreach driver [get_pins -hierarchical -filter "direction == output"] {
  if {[$driver is_hierarchical]} { continue }
  set net [$driver net]
  if {$net eq "NULL"} { continue }
  set sinks 0
  foreach other [sta::net_connected_pins_sorted $net] {
    if {![$other is_hierarchical] && [$other is_load]} { incr sinks }
  }
  set_load [expr {$wire_per_sink * $sinks}] $net
}

set report [open $::env(PORT_TIMING_REPORT) w]
report_checks -path_delay max -format end > $::env(PORT_TIMING_REPORT).paths

set clocks [all_clocks]
if {[llength $clocks] != 1} { fail "expected one clock, found [llength $clocks]" }
set clock [lindex $clocks 0]
set clock_pins {}
foreach source [get_property $clock sources] {
  lappend clock_pins [get_full_name $source]
}
puts $report "corner $::env(PORT_TIMING_CORNER)"
puts $report "period [get_property $clock period]"
puts $report [format "worst_slack setup %.1f hold %.1f" [worst_slack -max] [worst_slack -min]]

# unit instances
set unit_paths {}
foreach unit $::env(PORT_TIMING_UNITS) {
  set instances [get_cells -hierarchical -filter "ref_name == gsi_$unit"]
  if {[llength $instances] != 1} {
    fail "expected one instance of gsi_$unit, found [llength $instances]"
  }
  dict set unit_paths $unit [get_full_name [lindex $instances 0]]
}
set unit_of_path [dict create {*}[lreverse $unit_paths]]

proc in_unit {name} {
  dict for {unit path} $::unit_paths {
    if {[string equal -length [expr {[string length $path] + 1}] "$path/" $name]} { return 1 }
  }
  return 0
}

# Latest and earliest arrival over the leaf drivers of a net, and the required times over a set of
# its loads: setup the earliest, hold the latest. An empty list means the pin is not timed.
proc arrival_range {drivers} {
  set late {}
  set early {}
  foreach driver $drivers {
    foreach edge {rise fall} {
      set value [get_property $driver arrival_max_$edge]
      if {[finite $value]} { lappend late $value }
      set value [get_property $driver arrival_min_$edge]
      if {[finite $value]} { lappend early $value }
    }
  }
  if {$late eq {} || $early eq {}} { return {} }
  return [list [tcl::mathfunc::max {*}$late] [tcl::mathfunc::min {*}$early]]
}

proc required_range {loads} {
  set setup {}
  set hold {}
  foreach load $loads {
    foreach edge {rise fall} {
      set slack [get_property $load slack_max_$edge]
      set arrival [get_property $load arrival_max_$edge]
      if {[finite $slack] && [finite $arrival]} { lappend setup [expr {$arrival + $slack}] }
      set slack [get_property $load slack_min_$edge]
      set arrival [get_property $load arrival_min_$edge]
      if {[finite $slack] && [finite $arrival]} { lappend hold [expr {$arrival - $slack}] }
    }
  }
  if {$setup eq {} || $hold eq {}} { return {} }
  return [list [tcl::mathfunc::min {*}$setup] [tcl::mathfunc::max {*}$hold]]
}

# Pin times. Wires have no delay before layout, so a unit pin sees the arrival at the driver of its
# net and the required time at the loads on the far side of the pin.
set output_pins {}
dict for {unit path} $unit_paths {
  set prefix "$path/"
  puts $report "unit $unit $path"

  foreach pin [get_pins -of_objects [get_cells $path]] {
    set name [get_full_name $pin]
    set port [string range $name [string length $prefix] end]
    set direction [get_property $pin direction]
    set net [$pin net]
    if {$direction ni {input output}} {
      puts $report "$direction $port unsupported"
      continue
    }
    if {$net eq "NULL"} {
      puts $report "$direction $port open"
      continue
    }

    set drivers {}
    set inside_loads {}
    set outside_loads {}
    foreach other [sta::net_connected_pins_sorted $net] {
      if {[$other is_hierarchical]} { continue }
      set inside [string equal -length [string length $prefix] $prefix [get_full_name $other]]
      if {[$other is_driver]} {
        lappend drivers $other
      } elseif {[$other is_load]} {
        if {$inside} { lappend inside_loads $other } else { lappend outside_loads $other }
      }
    }

    if {$direction eq "input"} {
      set driver_names [lmap driver $drivers { get_full_name $driver }]
      if {[llength $driver_names] == 1 && [lindex $driver_names 0] in $clock_pins} {
        puts $report "input $port clock"
        continue
      }
      set required [required_range $inside_loads]
    } else {
      set required [required_range $outside_loads]
      lappend output_pins [list $unit $port $pin]
    }
    set arrival [arrival_range $drivers]
    if {$arrival eq {} || $required eq {}} {
      puts $report "$direction $port untimed"
    } else {
      puts $report [format "%s %s arrival %.3f %.3f required %.3f %.3f" $direction $port \
        {*}$arrival {*}$required]
    }
  }
}

# Crossings. From every unit output the walk follows its net, and the nets after combinational
# cells that lie in no unit, to the unit inputs that it reaches. Glue delays are kept per
# transition at each cell output, so that a unate cell is not charged the slower edge of the other
# transition.
proc edge_sources {sense to} {
  switch $sense {
    positive_unate { return [list $to] }
    negative_unate { return [expr {$to eq "rise" ? "fall" : "rise"}] }
    default { return {rise fall} }
  }
}

proc walk_crossings {unit port start} {
  global unit_of_path
  set crossings {}
  set delay($start) {rise {0.0 0.0} fall {0.0 0.0}}
  set queue [list $start]
  while {$queue ne {}} {
    set queue [lassign $queue current]
    set times $delay($current)
    foreach other [sta::net_connected_pins_sorted [$current net]] {
      if {[$other is_hierarchical]} {
        if {[get_property $other direction] ne "input"} { continue }
        set path [get_full_name [$other instance]]
        if {![dict exists $unit_of_path $path]} { continue }
        set target [list [dict get $unit_of_path $path] \
          [string range [get_full_name $other] [string length $path/] end]]
        set late [tcl::mathfunc::max {*}[lmap {edge range} $times { lindex $range 0 }]]
        set early [tcl::mathfunc::min {*}[lmap {edge range} $times { lindex $range 1 }]]
        set glue [expr {$current ne $start}]
        if {[dict exists $crossings $target]} {
          lassign [dict get $crossings $target] old_late old_early old_glue
          set late [expr {max($late, $old_late)}]
          set early [expr {min($early, $old_early)}]
          set glue [expr {$glue || $old_glue}]
        }
        dict set crossings $target [list $late $early $glue]
        continue
      }
      if {![$other is_load] || [in_unit [get_full_name $other]]} { continue }

      foreach vertex [$other vertices] {
        set edges [$vertex out_edge_iterator]
        while {[$edges has_next]} {
          set edge [$edges next]
          if {[$edge role] ne "combinational"} { continue }
          set to [$edge to_pin]
          set next {}
          foreach to_edge {rise fall} {
            set late_delay [get_property $edge delay_max_$to_edge]
            set early_delay [get_property $edge delay_min_$to_edge]
            if {![finite $late_delay] || ![finite $early_delay]} { continue }
            set late -1e30
            set early 1e30
            foreach from_edge [edge_sources [$edge sense] $to_edge] {
              lassign [dict get $times $from_edge] from_late from_early
              set late [expr {max($late, $from_late + $late_delay)}]
              set early [expr {min($early, $from_early + $early_delay)}]
            }
            lappend next $to_edge [list $late $early]
          }
          if {[llength $next] != 4} { continue }
          if {[info exists delay($to)]} {
            set merged {}
            set changed 0
            foreach to_edge {rise fall} {
              lassign [dict get $delay($to) $to_edge] old_late old_early
              lassign [dict get $next $to_edge] late early
              if {$late > $old_late || $early < $old_early} { set changed 1 }
              lappend merged $to_edge [list [expr {max($late, $old_late)}] \
                [expr {min($early, $old_early)}]]
            }
            if {!$changed} { continue }
            set next $merged
          }
          set delay($to) $next
          lappend queue $to
        }
        $edges finish
      }
    }
  }

  dict for {target value} $crossings {
    lassign $value late early glue
    if {$glue} {
      puts $::report [format "crossing %s %s %s %s glue %.3f %.3f" $unit $port {*}$target \
        $late $early]
    } else {
      puts $::report [format "crossing %s %s %s %s direct" $unit $port {*}$target]
    }
  }
}

foreach output $output_pins {
  walk_crossings {*}$output
}
puts $report "end"
close $report
