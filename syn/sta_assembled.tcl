# OpenSTA run of elb_ddrc assembled from its laid-out units (syn/sta_assembled.sh sets the
# environment): both corners, the block's constraints (syn/elb_ddrc.sdc), propagated clocks
# through the units' own clock trees, each unit's extracted parasitics on its instance; then
# setup, hold, recovery and removal at each corner and the port budgets
# (syn/timing_sections.tcl). Ends with an error when an endpoint fails, a port lacks a delay, a
# section has no endpoint, or the run is a trial (ELB_TRIAL names units without a layout).
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(ELB_${corner}_LIBS) {
    read_liberty -corner $corner $lib
  }
}
set spefs {}
set netlists [dict create]
set f [open $::env(ELB_UNITS)]
foreach line [split [read $f] "\n"] {
  if {[llength $line] != 4} {
    continue
  }
  lassign $line inst name netlist spef
  dict set netlists $netlist 1
  lappend spefs [list $inst $spef]
}
close $f
foreach netlist [dict keys $netlists] {
  read_verilog $netlist
}
read_verilog $::env(ELB_TOP_NETLIST)
link_design elb_ddrc
read_sdc $::env(ELB_SYN_DIR)/elb_ddrc.sdc
# The units' clock trees are in their netlists: every clock is propagated through them.
set_propagated_clock [all_clocks]
foreach row $spefs {
  lassign $row inst spef
  read_spef -path $inst $spef
}

set out [open $::env(ELB_REPORT) w]
source $::env(ELB_SYN_DIR)/timing_sections.tcl
say "design elb_ddrc, configuration $::env(ELB_CFG), assembled from the laid-out units, corners\
 WC BC"
if {$::env(ELB_TRIAL) ne ""} {
  say "TRIAL, NOT A SIGN-OFF: units taken from the synthesized netlist, without layout,\
 parasitics or clock tree: $::env(ELB_TRIAL)"
}
say "instances from layouts: [llength $spefs]"
foreach row $spefs {
  say "  [lindex $row 0]  [lindex $row 1]"
}
say "no wire parasitics: the top-level nets between units and the top level's own cells"
set all_failing [elb_check_sections {max min} 1]
set no_delay [elb_port_budgets $::env(ELB_REPORT).sdc]
say "\nclock latency and skew between the units (propagated through each unit's own tree):"
close $out
sta::redirect_file_append_begin $::env(ELB_REPORT)
foreach corner {WC BC} {
  report_clock_skew -setup -scenes $corner
  report_clock_skew -hold -scenes $corner
}
check_setup -verbose -unconstrained_endpoints -multiple_clock -no_clock -loops
foreach corner {WC BC} {
  foreach check {max min} {
    report_checks -path_delay $check -scenes $corner -fields {fanout capacitance slew} \
      -format full_clock_expanded
  }
}
sta::redirect_file_end
puts "sta_assembled: report in $::env(ELB_REPORT)"
if {$::env(ELB_TRIAL) ne ""} {
  error "sta_assembled: trial with units from the synthesized netlist ($::env(ELB_TRIAL)):\
 not a sign-off ($all_failing failing endpoints, $no_delay ports without a delay)"
}
if {$all_failing + $no_delay > 0} {
  error "sta_assembled: $all_failing failing endpoints, $no_delay ports without a delay"
}
