# Constraints of one unit laid out alone, in picoseconds

set clock_period 2500
create_clock -name core_clk -period $clock_period [get_ports i_clk]

# A unit alone must meet its share of the timing it has inside the full design. Each crossing
# between two units is split at the midpoint of its own slack, for setup at the slow corner and for
# hold at the fast one: an output must leave by the earliest midpoint of its crossings (and not
# before the latest hold midpoint), and an input is taken to arrive at the latest midpoint of the
# crossings into it. Every crossing then fits, and its two ends each get half of its slack unless
# another crossing of the same pin leaves one of them less. A bit that crosses to no other unit
# meets only the top level, which no layout holds, and gives its unit the whole slack. make
# pnr-budgets writes the budgets per unit into budgets/ and fails if the budgets of the two ends
# leave any crossing over the period or under its hold requirement. A bit that the full
# design does not time (a constant, an open output, the asynchronous Q-Channel request) gets the
# budget of a path that ends at the pin: no other unit reads such an output and no flop drives
# such an input, so it takes 0 ps outside the unit for both delays.
set default_max 0
set default_min 0

source [file join $::env(DESIGN_DIR) budgets $::env(DESIGN_NICKNAME).sdc]

foreach {port first last direction max min origin} $port_budgets {
  if {$max eq "default"} {
    set max $default_max
  }
  if {$min eq "default"} {
    set min $default_min
  }
  if {$first eq "-"} {
    set budget($port) [list $direction $max $min]
    continue
  }
  for {set index $first} {$index <= $last} {incr index} {
    set budget($port\[$index\]) [list $direction $max $min]
  }
}

# every port bit takes its own budget
foreach {direction ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
  foreach port $ports {
    set name [get_full_name $port]
    if {![info exists budget($name)] || [lindex $budget($name) 0] ne $direction} {
      error "no $direction budget for port $name of $::env(DESIGN_NICKNAME)"
    }
    lassign $budget($name) -> max min
    unset budget($name)
    if {$direction eq "input"} {
      set_input_delay -clock core_clk -max $max $port
      set_input_delay -clock core_clk -min $min $port
    } else {
      set_output_delay -clock core_clk -max $max $port
      set_output_delay -clock core_clk -min $min $port
    }
  }
}
if {[array size budget] > 0} {
  error "budgets for ports that $::env(DESIGN_NICKNAME) lacks: [lrange [lsort [array names budget]] 0 9]"
}

# The Q-Channel request is asynchronous and only enters through the two-flop synchronizer.
set qreq [get_ports -quiet i_qreq_n]
if {[llength $qreq] > 0} {
  set_false_path -from $qreq
}
