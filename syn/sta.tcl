source $::env(SYN_HOME)/common.tcl

load_models

# UNIT ABSTRACTS
# At full size mtr_top links each unit to the abstract its own run wrote. make syn-check has
# compared the RTL records already, and a missing file still stops the run here.
set abstracts {}
if { [env_var_exists_and_non_empty SYN_ABSTRACTS] } {
  set abstracts $::env(SYN_ABSTRACTS)
}
set unit_cells 0
set unit_area 0.0
set stale {}
if { [file exists $::env(WORK_HOME)/stale.txt] } {
  set stale [string trim [read_file $::env(WORK_HOME)/stale.txt]]
}
if { [llength $abstracts] > 0 && $stale ne "" } {
  puts "STALE ABSTRACTS (SYN_STALE_OK): [join $stale { }]"
}
foreach unit $abstracts {
  foreach corner {WC BC} {
    set lib [abstract_lib $unit $corner]
    if { ![file exists $lib] } {
      error "no abstract of $unit at $corner ($lib), run make synth-unit SYN_TOP=$unit first"
    }
    read_liberty -corner $corner $lib
  }
  set record [read_file [abstract_record $unit]]
  if { ![regexp -line {^# cells (\d+) area (\S+)$} $record line cells area] } {
    error "no cell count in [abstract_record $unit]"
  }
  puts [format "abstract %-10s %9d cells %12.1f um2  RTL record %s" $unit $cells $area \
    [string range [exec sha256sum [abstract_record $unit]] 0 11]]
  incr unit_cells $cells
  set unit_area [expr {$unit_area + $area}]
}

read_verilog $results/1_4_sta.v
link_checked $::env(DESIGN_NAME)
read_sdc $sdc
lassign [synth_stat] cells area

if { [llength $abstracts] > 0 } {
  set instances [get_cells -filter "ref_name =~ mtr_*"]
  if { [llength $instances] != [llength $abstracts] } {
    error "[llength $instances] unit instances for [llength $abstracts] abstracts"
  }

  # The reset synchronizer drives the reset pins of every unit, tens of picofarads, through one
  # cell before placement. Its net gets the load of one buffer input instead, as the unit runs
  # see an ideal reset port, and the reset tree is left to placement.
  set reset_nets {}
  foreach net [get_nets -of_objects [get_pins -of_objects $instances -filter "name == rst_n"]] {
    lappend reset_nets [get_full_name $net]
  }
  foreach net [lsort -unique $reset_nets] {
    puts "reset net $net loads [llength [get_pins -of_objects [get_nets $net]]] pins, set to 5 fF"
    set_load -subtract_pin_load 5.0 [get_nets $net]
  }

  set cells [expr {$cells + $unit_cells}]
  set area [format "%.1f" [expr {$area + $unit_area}]]
  puts "mtr_top with units: $cells cells, $area um2"
}

summary
if { [llength $abstracts] > 0 } {
  crossings WC max 20
  crossings BC max 10
  crossings BC min 20
}
if { [llength $abstracts] > 0 && $stale ne "" } {
  puts "\nSTALE ABSTRACTS (SYN_STALE_OK): [join $stale { }]"
}
summary_line $cells $area

# A unit run writes its own abstract for the level above.
if { [llength $abstracts] == 0 && $::env(DESIGN_NAME) ne "mtr_top" } {
  file mkdir $::env(SYN_ABSTRACT_DIR)
  foreach corner {WC BC} {
    write_timing_model -scene $corner -library_name $::env(DESIGN_NAME)_$corner \
      -cell_name $::env(DESIGN_NAME) [abstract_lib $::env(DESIGN_NAME) $corner]
  }
  puts "abstracts written to $::env(SYN_ABSTRACT_DIR)"
}
