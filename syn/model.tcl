source $::env(SYN_HOME)/common.tcl

set netlist [strip_parameters [rename_models [read_file $results/1_2_yosys.v]]]
set channel [open $results/1_3_models.v w]
puts -nonewline $channel $netlist
close $channel
# Linking one model frees the Verilog modules, so the netlist is read again for each.
foreach module [model_modules $netlist] {
  set module [lindex $module end]
  puts "\nMODEL $module"
  read_verilog $results/1_3_models.v
  link_checked $module
  read_sdc $sdc
  summary
  foreach corner {WC BC} {
    write_timing_model -scene $corner -library_name ${module}_$corner -cell_name $module \
      [model_lib $module $corner]
  }
}
