# make pnr-report: the budgets of the port-to-port paths of one run's top, from its own copy of
# the SDC. Exits non-zero when a path lacks a budget or its budgets leave less than its own delay.
lassign $argv sdc top
set ::env(DESIGN_NAME) $top

# The SDC commands are not needed to read its tables.
foreach command {create_clock set_input_delay set_output_delay} {
  proc $command args {}
}
foreach command {get_ports all_inputs all_outputs delete_from_list} {
  proc $command args { return {} }
}
source $sdc

set status 0
foreach path $port_paths {
  lassign $path path_top from to own
  if { $path_top ne $top } {
    continue
  }
  set figure(input) ""
  set figure(output) ""
  foreach entry $port_budgets {
    lassign $entry entry_top ports direction max
    if { $entry_top eq $top && [string match $ports [expr {$direction eq "input" ? $from : $to}]] } {
      set figure($direction) $max
    }
  }
  if { $figure(input) eq "" || $figure(output) eq "" } {
    puts "$top: $from -> $to has no budget on both ports"
    set status 1
    continue
  }
  set left [expr {$clk_period - $figure(input) - $figure(output)}]
  set verdict [expr {$left >= $own ? "ok" : "fails"}]
  puts [format "%s: %s -> %s, %d - %.1f - %.1f = %.1f ps for an own delay of %.1f ps, %s" \
    $top $from $to $clk_period $figure(input) $figure(output) $left $own $verdict]
  if { $left < $own } {
    set status 1
  }
}
exit $status
