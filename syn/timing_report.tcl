# Timing summary of elb_ddrc for syn/run_flow.sh, run by OpenROAD inside the OpenROAD flow.
# Reports cell count and area by top-level instance, then per check (setup, hold): worst slack per
# capturing clock, failing endpoints and total negative slack, the ten worst paths with their
# logic depth, the worst path into each unit, failing endpoints grouped by start and end unit,
# OpenSTA's constraint check, and the full worst path per clock.
# Inputs from the environment:
#   ELB_ODB, ELB_ODB_SDC   design and SDC in the flow's results folder
#   ELB_DATA_PINS_ONLY     1 before placement: the reset nets are not buffered yet, so recovery
#                          and removal checks are off and no parasitics are estimated
#   ELB_SPEF               extracted parasitics, used when the file exists (after routing)
#   ELB_CHECKS             max, or max min
#   ELB_REPORT, ELB_CFG    report file, configuration name
#   ELB_SIGNOFF            1: end with an error when any endpoint fails (layout sign-off)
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
proc say {msg} {
  puts $msg
  puts $::out $msg
}
# Instance path of a pin without the cell; hierarchy separators are '/' and '.'.
proc module_of {pin depth} {
  set parts [split [string map {\\ {}} [get_full_name $pin]] {/.}]
  set parts [lrange $parts 0 end-2]
  if {[llength $parts] == 0} {
    return "(top)"
  }
  return [join [lrange $parts 0 [expr {$depth - 1}]] /]
}
# Logic depth of a path: the cells it passes through between its start and end points, and how
# many of them are buffers or inverters; with the top-level instances it crosses.
proc path_depth {pe} {
  set cells 0
  set bufs 0
  set units {}
  set first 1
  foreach pt [get_property $pe points] {
    set pin [get_property $pt pin]
    if {[get_property $pin is_port] || [get_property $pin direction] ne "output"} {
      continue
    }
    set unit [module_of $pin 1]
    if {[lindex $units end] ne $unit} {
      lappend units $unit
    }
    # The first output pin of a path from a register is the launching Q.
    if {$first && [get_property $pe startpoint_clock] ne ""} {
      set first 0
      if {![get_property [get_property $pe startpoint] is_port]} {
        continue
      }
    }
    set first 0
    incr cells
    set ref [get_property [get_cells -of_objects $pin] ref_name]
    if {[regexp {^(BUF|INV|HB)} $ref]} {
      incr bufs
    }
  }
  return [list $cells $bufs [join $units " > "]]
}
proc clk_name {clk} {
  if {$clk eq "" || $clk eq "NULL"} {
    return "-"
  }
  return [get_name $clk]
}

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
say "design elb_ddrc, configuration $::env(ELB_CFG), $::env(ELB_ODB), corner $::env(CORNER)"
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

set all_failing 0
foreach check $::env(ELB_CHECKS) {
  set kind [expr {$check eq "max" ? "setup" : "hold"}]
  say "\n==== $kind ($check) ===="
  say "worst $kind slack per capturing clock (ps):"
  foreach clk [all_clocks] {
    set pe [lindex [find_timing_paths -path_delay $check -to $clk -group_path_count 1 \
      -sort_by_slack] 0]
    if {$pe ne ""} {
      say [format "  %-10s %10.1f" [get_name $clk] [get_property $pe slack]]
    }
  }
  set failing [find_timing_paths -path_delay $check -group_path_count 1000000 \
    -endpoint_path_count 1 -slack_max 0]
  incr all_failing [llength $failing]
  set tns 0.0
  set groups [dict create]
  foreach pe $failing {
    set slack [get_property $pe slack]
    set tns [expr {$tns + $slack}]
    set key [list [module_of [get_property $pe startpoint] 3] \
      [module_of [get_property $pe endpoint] 3]]
    if {[dict exists $groups $key]} {
      lassign [dict get $groups $key] n worst
      dict set groups $key [list [incr n] [expr {min($worst, $slack)}]]
    } else {
      dict set groups $key [list 1 $slack]
    }
  }
  say [format "failing %s endpoints: %d, total negative slack %.1f ps" $kind \
    [llength $failing] $tns]
  set ends [find_timing_paths -path_delay $check -group_path_count 20000 -endpoint_path_count 1 \
    -sort_by_slack]
  say "worst 10 $kind paths (slack ps, start clock, start point / end clock, end point;"
  say "  logic depth in cells, of which buffers and inverters; top-level instances crossed):"
  foreach pe [lrange $ends 0 9] {
    lassign [path_depth $pe] cells bufs units
    say [format "  %9.1f  %-8s %s\n             %-8s %s\n             depth %d (%d buf/inv)  %s" \
      [get_property $pe slack] [clk_name [get_property $pe startpoint_clock]] \
      [get_full_name [get_property $pe startpoint]] \
      [clk_name [get_property $pe endpoint_clock]] [get_full_name [get_property $pe endpoint]] \
      $cells $bufs $units]
  }
  # The worst path into each instance three levels down, of the 20000 worst endpoints.
  say "worst $kind path per end unit (slack ps, depth, buf/inv, end unit, start point / end point):"
  set seen [dict create]
  set rows {}
  foreach pe $ends {
    set unit [module_of [get_property $pe endpoint] 3]
    if {[dict exists $seen $unit]} {
      continue
    }
    dict set seen $unit 1
    lassign [path_depth $pe] cells bufs units
    lappend rows [format "  %9.1f %3d %3d  %-36s %s\n%57s %s" [get_property $pe slack] $cells \
      $bufs $unit [get_full_name [get_property $pe startpoint]] "" \
      [get_full_name [get_property $pe endpoint]]]
  }
  foreach row $rows {
    say $row
  }
  say "failing $kind endpoints by start and end instance path (count, worst slack ps):"
  set rows {}
  dict for {key val} $groups {
    lappend rows [list {*}$val {*}$key]
  }
  foreach row [lsort -real -index 1 $rows] {
    lassign $row n worst from to
    say [format "  %6d %9.1f  %s -> %s" $n $worst $from $to]
  }
}
say "\nconstraint check (check_setup: unclocked, unconstrained, loops; empty when clean):"
close $out
sta::redirect_file_append_begin $::env(ELB_REPORT)
check_setup -verbose -unconstrained_endpoints -multiple_clock -no_clock -loops
sta::redirect_file_end
foreach check $::env(ELB_CHECKS) {
  report_checks -path_delay $check -fields {fanout capacitance slew} \
    -format full_clock_expanded >> $::env(ELB_REPORT)
}
# Sign-off (the finished layout): any failing endpoint fails the run, after the report is written.
if {[info exists ::env(ELB_SIGNOFF)] && $::env(ELB_SIGNOFF) && $all_failing > 0} {
  error "timing sign-off: $all_failing failing endpoints at corner $::env(CORNER)"
}
