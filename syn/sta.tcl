source $::env(SYN_HOME)/common.tcl

# Modelled modules are dropped from the netlist so that their instances link to the models.
set netlist [read_file $results/1_3_models.v]
foreach module [model_modules $netlist] {
  set module [lindex $module end]
  foreach corner {WC BC} {
    read_liberty -corner $corner [model_lib $module $corner]
  }
  set start [string first "module $module " $netlist]
  set previous [string last "endmodule" $netlist $start]
  set start [expr {$previous < 0 ? 0 : $previous + 9}]
  set stop [string first "endmodule" $netlist $start]
  set netlist [string replace $netlist $start [expr {$stop + 9}] ""]
}
set channel [open $results/1_4_sta.v w]
puts -nonewline $channel $netlist
close $channel
unset netlist

read_verilog $results/1_4_sta.v
link_design $::env(DESIGN_NAME)
read_sdc $sdc
summary
