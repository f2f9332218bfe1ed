# Arrival and required times at the pins of each unit in the synthesized full design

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

# Wires have no delay before layout, so a unit pin sees the arrival at the driver of its net and
# the required time at the loads on the far side.
foreach unit $::env(PORT_TIMING_UNITS) {
  set instances [get_cells -hierarchical -filter "ref_name == gsi_$unit"]
  if {[llength $instances] != 1} {
    fail "expected one instance of gsi_$unit, found [llength $instances]"
  }
  set path [get_full_name [lindex $instances 0]]
  set prefix "$path/"
  puts $report "unit $unit $path"

  foreach pin [get_pins -of_objects [lindex $instances 0]] {
    set name [get_full_name $pin]
    set port [string range $name [string length $prefix] end]
    set direction [get_property $pin direction]
    set net [$pin net]
    if {$net eq "NULL"} {
      puts $report "$direction $port open"
      continue
    }

    set inside_loads {}
    set outside_loads {}
    set outside_drivers {}
    foreach other [sta::net_connected_pins_sorted $net] {
      if {[$other is_hierarchical]} { continue }
      set inside [string equal -length [string length $prefix] $prefix [get_full_name $other]]
      if {$inside && [$other is_load]} {
        lappend inside_loads $other
      } elseif {!$inside && [$other is_load]} {
        lappend outside_loads $other
      } elseif {!$inside && [$other is_driver]} {
        lappend outside_drivers $other
      }
    }

    if {$direction eq "input"} {
      set drivers [lmap driver $outside_drivers { get_full_name $driver }]
      if {[llength $drivers] == 1 && [lindex $drivers 0] in $clock_pins} {
        puts $report "input $port clock"
        continue
      }
      set timed 0
      foreach load $inside_loads {
        foreach edge {rise fall} {
          if {[finite [get_property $load slack_max_$edge]]} { set timed 1 }
        }
      }
      set arrival_max {}
      set arrival_min {}
      foreach driver $outside_drivers {
        foreach edge {rise fall} {
          set late [get_property $driver arrival_max_$edge]
          set early [get_property $driver arrival_min_$edge]
          if {[finite $late]} { lappend arrival_max $late }
          if {[finite $early]} { lappend arrival_min $early }
        }
      }
      if {!$timed || [llength $arrival_max] == 0 || [llength $arrival_min] == 0} {
        puts $report "input $port untimed"
      } else {
        puts $report [format "input %s arrival %.1f %.1f" $port \
          [tcl::mathfunc::max {*}$arrival_max] [tcl::mathfunc::min {*}$arrival_min]]
      }
    } elseif {$direction eq "output"} {
      # required time of a load = its arrival plus its slack, per edge
      set required_max {}
      set required_min {}
      foreach load $outside_loads {
        foreach edge {rise fall} {
          set late_slack [get_property $load slack_max_$edge]
          set late [get_property $load arrival_max_$edge]
          if {[finite $late_slack] && [finite $late]} {
            lappend required_max [expr {$late + $late_slack}]
          }
          set early_slack [get_property $load slack_min_$edge]
          set early [get_property $load arrival_min_$edge]
          if {[finite $early_slack] && [finite $early]} {
            lappend required_min [expr {$early - $early_slack}]
          }
        }
      }
      if {[llength $required_max] == 0 || [llength $required_min] == 0} {
        puts $report "output $port untimed"
      } else {
        puts $report [format "output %s required %.1f %.1f" $port \
          [tcl::mathfunc::min {*}$required_max] [tcl::mathfunc::max {*}$required_min]]
      }
    } else {
      puts $report "$direction $port unsupported"
    }
  }
}
puts $report "end"
close $report
