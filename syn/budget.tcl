source [file join [file dirname [info script]] common.tcl]

load_models
read_verilog $results/1_4_sta.v
link_checked $::env(DESIGN_NAME)
read_sdc $sdc
set ::sta_recovery_removal_checks_enabled 0

set instance $::env(SYN_BUDGET_INST)
set period 3125

# The leaf pin that drives a pin of the instance, outside it for an input and inside for an
# output. Before placement the net has no delay, so its arrival is the arrival at the pin.
proc driver_of { pin } {
  set nets [get_nets -of_objects $pin]
  if { [get_property $pin direction] eq "output" } {
    set nets [get_nets [get_full_name $pin]]
  }
  foreach candidate [get_pins -of_objects $nets] {
    if { ![get_property $candidate is_hierarchical] && [get_property $candidate direction] eq "output" } {
      return [get_full_name $candidate]
    }
  }
  foreach port [get_ports -of_objects $nets] {
    return [get_full_name $port]
  }
  error "no driver of [get_full_name $pin]"
}

# Arrival at the driver on each of the worst paths through a pin
proc arrivals { pin min_max corner } {
  set driver [driver_of $pin]
  set figures {}
  foreach path_end [find_timing_paths -path_delay $min_max -scenes $corner -through $pin \
                      -group_path_count 20 -endpoint_path_count 1] {
    foreach point [get_property $path_end points] {
      if { [get_full_name [get_property $point pin]] eq $driver } {
        lappend figures [list [get_property $point arrival] [get_property $path_end slack]]
      }
    }
  }
  return $figures
}

proc bus_of { pin } {
  regsub {\[\d+\]$} [lindex [split [get_full_name $pin] /] end] "" bus
  return $bus
}

# PIN FIGURES
# An input takes its latest arrival at WC as -max and its earliest at BC as -min. An output is
# required by the earliest (arrival + setup slack) at WC and held until the latest (arrival -
# hold slack) at BC, which gives -max = period - required and -min = -held.
set budgets {}
foreach pattern $::env(SYN_BUDGET_PINS) {
  foreach pin [get_pins $instance/$pattern] {
    set bus [bus_of $pin]
    set direction [get_property $pin direction]
    set late {}
    set early {}
    foreach figure [arrivals $pin max WC] {
      lassign $figure arrival slack
      lappend late [expr {$direction eq "input" ? $arrival : $period - ($arrival + $slack)}]
    }
    foreach figure [arrivals $pin min BC] {
      lassign $figure arrival slack
      lappend early [expr {$direction eq "input" ? $arrival : -($arrival - $slack)}]
    }
    if { [llength $late] == 0 || [llength $early] == 0 } {
      puts [format "BUDGET_PIN %-6s %s unconstrained" $direction [get_full_name $pin]]
      continue
    }
    set max [tcl::mathfunc::max {*}$late]
    set min [tcl::mathfunc::min {*}$early]
    puts [format "BUDGET_PIN %-6s %-28s max %8.1f min %8.1f" $direction [get_full_name $pin] $max $min]
    if { [dict exists $budgets $bus] } {
      lassign [dict get $budgets $bus] _ bus_max bus_min
      set max [expr {max($max, $bus_max)}]
      set min [expr {min($min, $bus_min)}]
    }
    dict set budgets $bus [list $direction $max $min]
  }
}
dict for {bus figure} $budgets {
  lassign $figure direction max min
  puts [format "BUDGET %s %-6s %-20s %8.1f %8.1f" $::env(DESIGN_NAME) $direction $bus $max $min]
}

# OWN DELAY
# The longest path at WC from an input pin of the list to an output pin of the list, through
# the instance.
set inputs {}
set outputs {}
set own {}
foreach pattern $::env(SYN_BUDGET_PINS) {
  foreach pin [get_pins $instance/$pattern] {
    if { [get_property $pin direction] eq "input" } {
      lappend inputs $pin
    } else {
      lappend outputs $pin
    }
  }
}
foreach input $inputs {
  set from [driver_of $input]
  foreach output $outputs {
    set to [driver_of $output]
    foreach path_end [find_timing_paths -path_delay max -scenes WC -through $input -through $output \
                        -group_path_count 1] {
      set start ""
      set stop ""
      foreach point [get_property $path_end points] {
        set name [get_full_name [get_property $point pin]]
        if { $name eq $from } {
          set start [get_property $point arrival]
        } elseif { $name eq $to } {
          set stop [get_property $point arrival]
        }
      }
      if { $start ne "" && $stop ne "" } {
        set key "[bus_of $input] [bus_of $output]"
        set delay [expr {$stop - $start}]
        if { ![dict exists $own $key] || [dict get $own $key] < $delay } {
          dict set own $key $delay
        }
      }
    }
  }
}
dict for {key delay} $own {
  puts [format "BUDGET_PATH %s %-40s %8.1f" $::env(DESIGN_NAME) $key $delay]
}
