# Timing summary of elb_ddrc or one of its units, run by OpenROAD inside the OpenROAD flow.
# Reports cell count and area by top-level instance, then at every corner of the flow and per check
# (setup, hold; recovery and removal after placement; syn/timing_sections.tcl): worst slack per
# capturing clock, failing endpoints and total negative slack, the ten worst paths with their
# logic depth, the worst path into each unit, failing endpoints grouped by start and end unit;
# then the delays of every port, OpenSTA's constraint check, and the full worst path per check.
# Inputs from the environment:
#   ELB_ODB, ELB_ODB_SDC   design and SDC in the flow's results folder
#   ELB_DATA_PINS_ONLY     1 before placement: the reset nets are not buffered yet, so recovery
#                          and removal checks are off and no parasitics are estimated
#   ELB_SPEF               extracted parasitics, used when the file exists (after routing)
#   ELB_CHECKS             max, or max min
#   ELB_REPORT, ELB_CFG    report file, configuration name
#   ELB_SIGNOFF            1: end with an error when any endpoint fails or a port lacks a delay
# The corners are the flow's: CORNERS (every one, as a scene each) or else CORNER.
source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(ELB_ODB) $::env(ELB_ODB_SDC)
if {$::env(ELB_DATA_PINS_ONLY)} {
  set sta_recovery_removal_checks_enabled 0
} elseif {[file exists $::env(ELB_SPEF)]} {
  read_spef $::env(ELB_SPEF)
} else {
  estimate_parasitics -placement
}
set out [open $::env(ELB_REPORT) w]
source $::env(ELB_SYN_DIR)/timing_sections.tcl

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set unit_insts [dict create]
set unit_area [dict create]
set total_area 0.0
set flops 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isSequential]} {
    incr flops
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  set unit [lindex [split [string map {\\ {}} [$inst getName]] {/.}] 0]
  dict incr unit_insts $unit
  if {![dict exists $unit_area $unit]} {
    dict set unit_area $unit 0.0
  }
  dict set unit_area $unit [expr {[dict get $unit_area $unit] + $area}]
  set total_area [expr {$total_area + $area}]
}
set corner_labels {}
foreach corner [elb_corners] {
  lappend corner_labels [lindex $corner 0]
}
say "design $::env(DESIGN_NAME), configuration $::env(ELB_CFG), $::env(ELB_ODB),\
 corners [join $corner_labels { }]"
say [format "instances: %d (%d sequential, %d macros), cell area %.1f um^2" \
  [llength [$block getInsts]] $flops $macros $total_area]
# A finished layout: signal nets with two or more connections and no routed wire.
if {$::env(ELB_SPEF) ne "" && [file exists $::env(ELB_SPEF)]} {
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net getSigType] eq "POWER" || [$net getSigType] eq "GROUND"} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    if {[$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  say "unrouted signal nets: $unrouted"
}
say "instances and area by top-level instance (over 1 % of the area):"
foreach unit [lsort [dict keys $unit_insts]] {
  if {[dict get $unit_area $unit] > 0.01 * $total_area} {
    say [format "  %-32s %8d %12.1f" $unit [dict get $unit_insts $unit] \
      [dict get $unit_area $unit]]
  }
}

set all_failing [elb_check_sections $::env(ELB_CHECKS) [expr {!$::env(ELB_DATA_PINS_ONLY)}]]
set no_delay [elb_port_budgets $::env(ELB_REPORT).sdc]
say "\nconstraint check (check_setup: unclocked, unconstrained, loops; empty when clean):"
close $out
sta::redirect_file_append_begin $::env(ELB_REPORT)
check_setup -verbose -unconstrained_endpoints -multiple_clock -no_clock -loops
sta::redirect_file_end
foreach corner [elb_corners] {
  lassign $corner label scene_args
  foreach check $::env(ELB_CHECKS) {
    report_checks -path_delay $check {*}$scene_args -fields {fanout capacitance slew} \
      -format full_clock_expanded >> $::env(ELB_REPORT)
  }
}
# Sign-off: any failing endpoint or port without a delay fails the run, after the report is
# written.
if {[info exists ::env(ELB_SIGNOFF)] && $::env(ELB_SIGNOFF) && $all_failing + $no_delay > 0} {
  error "timing sign-off: $all_failing failing endpoints, $no_delay ports without a delay"
}
