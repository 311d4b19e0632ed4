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
# Black-boxed units keep their parameter lists, which the OpenSTA reader does not accept.
while { [set start [string first " #(\n" $netlist]] >= 0 } {
  set stop [string first "\n  ) " $netlist $start]
  set netlist [string replace $netlist $start [expr {$stop + 3}] ""]
}
set channel [open $results/1_4_sta.v w]
puts -nonewline $channel $netlist
close $channel
unset netlist

# UNIT ABSTRACTS
# At full size mtr_top links each unit to the abstract its own run wrote. A missing abstract
# stops the run.
if { [env_var_exists_and_non_empty SYN_ABSTRACTS] } {
  foreach unit $::env(SYN_ABSTRACTS) {
    foreach corner {WC BC} {
      set lib [abstract_lib $unit $corner]
      if { ![file exists $lib] } {
        error "no abstract of $unit at $corner ($lib), run make synth-unit SYN_TOP=$unit first"
      }
      read_liberty -corner $corner $lib
    }
  }
}

read_verilog $results/1_4_sta.v
link_design $::env(DESIGN_NAME)
read_sdc $sdc
synth_stat
summary

# A unit run writes its own abstract for the level above.
if { $::env(DESIGN_NAME) ne "mtr_top" } {
  file mkdir $::env(SYN_ABSTRACT_DIR)
  foreach corner {WC BC} {
    write_timing_model -scene $corner -library_name $::env(DESIGN_NAME)_$corner \
      -cell_name $::env(DESIGN_NAME) [abstract_lib $::env(DESIGN_NAME) $corner]
  }
  puts "abstracts written to $::env(SYN_ABSTRACT_DIR)"
}
