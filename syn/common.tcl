# CORNERS
source $::env(SCRIPTS_DIR)/util.tcl
suppress_msg 1111 1212
source $::env(SCRIPTS_DIR)/read_liberty.tcl

set results $::env(RESULTS_DIR)
set sdc $results/1_2_yosys.sdc

# Modules named in SYN_STA_MODELS are timed on their own and replaced by a Liberty model per
# corner, which keeps OpenSTA within memory at full size. Yosys gives them escaped names, which
# are replaced by plain ones (mtr_cmul_model0) because OpenSTA stores brackets escaped.
proc rename_models { netlist } {
  set index 0
  if { [env_var_exists_and_non_empty SYN_STA_MODELS] } {
    foreach pattern $::env(SYN_STA_MODELS) {
      foreach {line name} [regexp -all -inline -line "^module \\\\(${pattern}\\S*)" $netlist] {
        set netlist [string map [list "\\$name " "${pattern}_model$index "] $netlist]
        incr index
      }
    }
  }
  return $netlist
}

# Black-boxed units keep their parameter lists, which the OpenSTA reader does not accept.
proc strip_parameters { netlist } {
  while { [set start [string first " #(\n" $netlist]] >= 0 } {
    set stop [string first "\n  ) " $netlist $start]
    set netlist [string replace $netlist $start [expr {$stop + 3}] ""]
  }
  return $netlist
}

proc model_modules { netlist } {
  return [regexp -all -inline -line {^module \S+_model\d+\M} $netlist]
}

proc model_lib { module corner } {
  return $::results/[lindex $module end]_$corner.lib
}

# Modelled modules are dropped from the netlist so that their instances link to the models. The
# result is the netlist that the timing scripts read.
proc load_models { } {
  set results $::results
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
}

proc abstract_lib { unit corner } {
  return $::env(SYN_ABSTRACT_DIR)/${unit}_$corner.lib
}

proc abstract_record { unit } {
  return $::env(SYN_ABSTRACT_DIR)/$unit.rtl
}

proc read_file { path } {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

# A module or port that the netlist names and no library or abstract has, or a bus of another
# width, would be linked as an empty black box or open pins, and its paths would vanish from the
# report.
proc link_checked { top } {
  sta::redirect_string_begin
  set failed [catch { link_design $top } message]
  set text [sta::redirect_string_end]
  puts -nonewline $text
  if { $failed } {
    error "link of $top failed: $message"
  }
  set missing [regexp -all -inline -line {^Warning \d+: .*(not found|does not match).*$} $text]
  if { [llength $missing] > 0 } {
    error "link of $top left [llength $missing] modules or ports unresolved or of the wrong width"
  }
}

# LOGIC DEPTH
# Combinational cells between launch and capture, counted by their output pins. The launching
# register is left out, and a modelled module counts as one cell.
proc logic_depth { path_end } {
  set depth 0
  foreach point [lrange [get_property $path_end points] 1 end] {
    set pin [get_property $point pin]
    if { ![get_property $pin is_hierarchical] && ![get_property $pin is_port]
         && [get_property $pin direction] == "output" } {
      incr depth
    }
  }
  return $depth
}

proc path_line { path_end } {
  return [format "%8.1f %5d  %s -> %s" [get_property $path_end slack] [logic_depth $path_end] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}

# Worst endpoints of all paths, then of the register-to-register paths
proc worst_paths { corner count } {
  set path_ends [find_timing_paths -path_delay max -scenes $corner \
                   -group_path_count $count -endpoint_path_count 1 -sort_by_slack]
  puts "\nWORST $count SETUP ENDPOINTS ($corner)"
  puts [format "%8s %5s  %s" slack depth "startpoint -> endpoint"]
  foreach path_end $path_ends {
    puts [path_line $path_end]
  }
  set path_ends [find_timing_paths -path_delay max -scenes $corner \
                   -from [all_registers -clock_pins] -to [all_registers -data_pins] \
                   -group_path_count $count -endpoint_path_count 1 -sort_by_slack]
  puts "\nWORST $count INTERNAL SETUP ENDPOINTS ($corner)"
  foreach path_end $path_ends {
    puts [path_line $path_end]
  }
}

# Cell count and area of the whole netlist from the Yosys report, macros included
proc synth_stat { } {
  set text [read_file $::env(REPORTS_DIR)/synth_stat.txt]
  set area [lindex [regexp -all -inline -line {Chip area for (?:top )?module.*: (\S+)} $text] end]
  set cells [lindex [regexp -all -inline -line {^\s+(\d+) +\S+ cells$} $text] end]
  puts "yosys cells and area: $cells cells, $area um2"
  return [list $cells $area]
}

# UNIT CROSSINGS
# The worst path of every pair of launching and capturing units, with the unit pins it passes.
# A register or port of mtr_top itself counts as the unit mtr_top.
proc crossings { corner min_max count } {
  set path_ends [find_timing_paths -path_delay $min_max -scenes $corner -group_path_count 50000 \
                   -endpoint_path_count 1 -sort_by_slack]
  set check [expr {$min_max eq "max" ? "SETUP" : "HOLD"}]
  puts "\nWORST $count UNIT CROSSINGS, $check ($corner), one per pair of units"
  puts [format "%8s %5s  %s" slack depth "launch > capture: unit pins on the path"]
  set pairs {}
  foreach path_end $path_ends {
    set pins {}
    set owners {}
    set points [get_property $path_end points]
    foreach point $points {
      set pin [get_property $point pin]
      if { [get_property $pin is_port] } {
        lappend pins [get_full_name $pin]
        lappend owners port
      } elseif { ![get_property $pin is_hierarchical] } {
        set cell [get_cells -of_objects $pin]
        if { [lsearch -exact $::abstracts [get_property $cell ref_name]] >= 0 } {
          if { [lindex $pins end] ne [get_full_name $pin] } {
            lappend pins [get_full_name $pin]
          }
          lappend owners [get_full_name $cell]
        } elseif { $point eq [lindex $points 0] || $point eq [lindex $points end] } {
          lappend pins [get_full_name $pin]
          lappend owners mtr_top
        }
      }
    }
    set pair "[lindex $owners 0] > [lindex $owners end]"
    if { [dict exists $pairs $pair] } {
      continue
    }
    dict set pairs $pair 1
    puts [format "%8.1f %5d  %s: %s" [get_property $path_end slack] [logic_depth $path_end] \
      $pair [join $pins " > "]]
    if { [dict size $pairs] >= $count } {
      break
    }
  }
}

# One line per run for the summary of make synth-report
proc summary_line { cells area } {
  set figures {}
  foreach {corner min_max} {WC max BC max} {
    lappend figures [worst_slack_of [find_timing_paths -path_delay $min_max -scenes $corner]]
  }
  lappend figures [worst_slack_of [find_timing_paths -path_delay max -scenes WC \
    -from [all_registers -clock_pins] -to [all_registers -data_pins]]]
  foreach corner {WC BC} {
    lappend figures [worst_slack_of [find_timing_paths -path_delay min -scenes $corner]]
  }
  puts "SUMMARY $::env(DESIGN_NAME) $cells $area [join $figures { }]"
}

proc worst_slack_of { path_ends } {
  set path_end [lindex $path_ends 0]
  if { $path_end eq "" } {
    return "none"
  }
  return [format "%.1f" [get_property $path_end slack]]
}

proc summary { } {
  # The reset nets are not buffered before placement, so recovery and removal wait for the
  # post-placement reports. Every data pin is timed.
  set ::sta_recovery_removal_checks_enabled 0

  puts "leaf instances [llength [get_cells -hierarchical * -filter "is_hierarchical == 0"]]"
  foreach corner {WC BC} {
    foreach min_max {max min} {
      set path_end [lindex [find_timing_paths -path_delay $min_max -scenes $corner] 0]
      if { $path_end ne "" } {
        puts [format "worst %s slack %s %.1f ps" $min_max $corner [get_property $path_end slack]]
      }
    }
  }
  worst_paths WC 10
  worst_paths BC 5
  set macros [get_cells -hierarchical * -filter "ref_name =~ fake*"]
  if { [llength $macros] > 0 } {
    puts "\nWORST 5 MACRO READ PATHS (WC), [llength $macros] macros"
    foreach path_end [find_timing_paths -path_delay max -scenes WC -from $macros \
                        -group_path_count 5 -endpoint_path_count 1 -sort_by_slack] {
      puts [path_line $path_end]
    }
  }
  puts "\nWORST 5 HOLD ENDPOINTS (BC)"
  foreach path_end [find_timing_paths -path_delay min -scenes BC -group_path_count 5 \
                      -endpoint_path_count 1 -sort_by_slack] {
    puts [path_line $path_end]
  }
  report_checks -path_delay max -scenes WC -fields {fanout slew cap} -digits 1
}
