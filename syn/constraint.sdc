set clk_period 3125

# PORT BUDGETS
# Every port faces a register in a neighbouring unit or in the host fabric on the same clock.
# A register-to-register path that crosses the boundary gets half the period on each side, so
# the two -max budgets add up to no more than one period.
# The -min input delay of 25 ps is below the fast-corner clock-to-Q of the asap7 flip-flops
# (about 40 ps), so input hold is checked with margin. The -min output delay of -10 ps makes
# every output hold for 10 ps after the edge, the hold time allowed for the receiving flop.
set input_budget_max 1560
set input_budget_min 25
set output_budget_max 1560
set output_budget_min -10

# CLOCK INSERTION AT THE PORTS
# After clock-tree synthesis the neighbour's register sits on the same tree as this unit's own.
# A layout run therefore launches every input and captures every output after the register
# insertion delay of the tree, earliest and latest per corner (ps), taken from the mtr_io_dlq
# layout run after clock-tree synthesis. Synthesis and the placement stages before the tree keep
# ideal clocks, and make synth times the ports without a shift.
set clock_insertion {WC {144 161} BC {79 86}}
if { ![info exists ::env(SYN_LAYOUT_RUN)] } {
  set clock_insertion {WC {0 0} BC {0 0}}
}

# BUDGETS OF PORT-TO-PORT PATHS
# A path that runs combinationally from an input port of a layout run's top to an output port
# would meet the two half-period budgets only with no logic. Such ports take the arrival (input)
# and required time (output) that the enclosing design gives the same pins, from make syn-budget
# on the source run. An output's -max is the period less its required time and its -min the
# negative of its hold time. The clock insertion shifts apply as above. make pnr-report checks
# that the period less both -max budgets covers the path's own delay in the source run.
#
#   top           ports        dir     -max     -min   source run and RTL
set port_budgets {
  {mtr_csr_host   host_word*      input   253.6    50.7   {make syn-budget SYN_TOP=mtr_csr SYN_SIZE=layout SYN_BUDGET_INST=u_host, RTL a594157}}
  {mtr_csr_host   host_wdata*     input   221.1    48.1   {make syn-budget SYN_TOP=mtr_csr SYN_SIZE=layout SYN_BUDGET_INST=u_host, RTL a594157}}
  {mtr_csr_host   sch_csr_live*   input  1560.0    25.0   {make syn-budget SYN_TOP=mtr_csr SYN_SIZE=layout SYN_BUDGET_INST=u_host, RTL a594157}}
  {mtr_csr_host   host_rdata*     output  109.0    19.8   {make syn-budget SYN_TOP=mtr_csr SYN_SIZE=layout SYN_BUDGET_INST=u_host, RTL a594157}}
  {mtr_csr_host   host_locked*    output   90.9    17.1   {make syn-budget SYN_TOP=mtr_csr SYN_SIZE=layout SYN_BUDGET_INST=u_host, RTL a594157}}
  {mtr_csr_host   host_chk_need*  output  150.3    18.0   {make syn-budget SYN_TOP=mtr_csr SYN_SIZE=layout SYN_BUDGET_INST=u_host, RTL a594157}}
}
#   top           from          to             own delay (ps)  reason
set port_paths {
  {mtr_csr_host   host_word     host_rdata     487.4  {the word index of the APB access selects the read data}}
  {mtr_csr_host   host_word     host_locked    383.4  {the word index picks the tenant whose lock answers the access}}
  {mtr_csr_host   host_word     host_chk_need  393.4  {a write asks for the page check by the word it writes}}
  {mtr_csr_host   host_wdata    host_chk_need  160.3  {a write of TEN_EN asks for it by the tenants its data enables}}
  {mtr_csr_host   sch_csr_live  host_locked    291.6  {a tenant with live jobs locks its registers}}
}

# PORT DELAYS
# An input is launched by the neighbour's register, so setup takes the latest launch and hold the
# earliest. An output is captured by it, so setup takes the earliest capture and hold the latest.
# In the flow one set of port delays serves both corners, with the figures of the corner where
# each check is tight: setup at WC and hold at BC. signoff.tcl reads this file again once per
# corner with ::mtr_signoff_corner set, and times that corner with its own figures.
if { [info exists ::mtr_signoff_corner] } {
  lassign [dict get $clock_insertion $::mtr_signoff_corner] launch_early launch_late
  set capture_early $launch_early
  set capture_late $launch_late
} else {
  create_clock -name clk -period $clk_period [get_ports clk]
  lassign [dict get $clock_insertion WC] capture_early launch_late
  lassign [dict get $clock_insertion BC] launch_early capture_late
}

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [expr {$input_budget_max + $launch_late}] -clock clk $data_inputs
set_input_delay -min [expr {$input_budget_min + $launch_early}] -clock clk $data_inputs
set_output_delay -max [expr {$output_budget_max - $capture_early}] -clock clk [all_outputs]
set_output_delay -min [expr {$output_budget_min - $capture_late}] -clock clk [all_outputs]

set run_top [expr {[info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : ""}]
foreach budget $port_budgets {
  lassign $budget budget_top budget_ports budget_direction budget_max budget_min
  if { $budget_top ne $run_top } {
    continue
  }
  if { $budget_direction eq "input" } {
    set_input_delay -max [expr {$budget_max + $launch_late}] -clock clk [get_ports $budget_ports]
    set_input_delay -min [expr {$budget_min + $launch_early}] -clock clk [get_ports $budget_ports]
  } else {
    set_output_delay -max [expr {$budget_max - $capture_early}] -clock clk [get_ports $budget_ports]
    set_output_delay -min [expr {$budget_min - $capture_late}] -clock clk [get_ports $budget_ports]
  }
}
