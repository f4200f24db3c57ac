# Timing report sections of elb_ddrc in OpenSTA, sourced by syn/timing_report.tcl (inside the
# OpenROAD flow) and syn/sta_assembled.tcl (the assembled units). Every line goes to the report
# file ::out and to the log. syn/pnr_report.py and syn/sta_assembled.tcl read the sections:
#   ==== <kind> (<max|min>) at <corner> ====   kind: setup, hold, recovery, removal
#   worst <kind> slack per capturing clock (ps): / failing <kind> endpoints: N, total negative ...
#   ==== port budgets ====                     delays of every port; ports without one
# Setup and hold take every check of their side (flop data pins, outputs, bounded crossings) but
# the asynchronous clear and preset pins, which recovery and removal take.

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

# The corners to report: label and the find_timing_paths arguments that select it. With the
# flow's CORNERS the scenes are the corners; without, the one scene is the flow's CORNER.
proc elb_corners {} {
  set scenes [sta::scenes]
  if {[llength $scenes] == 1 && [info exists ::env(CORNER)] && $::env(CORNER) ne ""} {
    return [list [list $::env(CORNER) {}]]
  }
  set corners {}
  foreach scene $scenes {
    lappend corners [list $scene [list -scenes $scene]]
  }
  return $corners
}

# One section: the path ends of one kind (each endpoint's worst path), at one corner.
# A section without a timed endpoint counts as one failure: the check did not run.
proc elb_section {kind check label ends} {
  say "\n==== $kind ($check) at $label ===="
  say "endpoints timed: [llength $ends]"
  if {[llength $ends] == 0} {
    say "no $kind endpoint timed: counted as a failure"
    return 1
  }
  say "worst $kind slack per capturing clock (ps):"
  set worst [dict create]
  foreach pe $ends {
    set clk [clk_name [get_property $pe endpoint_clock]]
    set slack [get_property $pe slack]
    if {![dict exists $worst $clk] || $slack < [dict get $worst $clk]} {
      dict set worst $clk $slack
    }
  }
  foreach clk [lsort [dict keys $worst]] {
    say [format "  %-10s %10.1f" $clk [dict get $worst $clk]]
  }
  set failing {}
  set tns 0.0
  set groups [dict create]
  foreach pe $ends {
    set slack [get_property $pe slack]
    if {$slack >= 0} {
      continue
    }
    lappend failing $pe
    set tns [expr {$tns + $slack}]
    set key [list [module_of [get_property $pe startpoint] 3] \
      [module_of [get_property $pe endpoint] 3]]
    if {[dict exists $groups $key]} {
      lassign [dict get $groups $key] n wslack
      dict set groups $key [list [incr n] [expr {min($wslack, $slack)}]]
    } else {
      dict set groups $key [list 1 $slack]
    }
  }
  say [format "failing %s endpoints: %d, total negative slack %.1f ps" $kind \
    [llength $failing] $tns]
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
  say "worst $kind path per end unit (slack ps, depth, buf/inv, end unit, start point / end point):"
  set seen [dict create]
  foreach pe [lrange $ends 0 19999] {
    set unit [module_of [get_property $pe endpoint] 3]
    if {[dict exists $seen $unit]} {
      continue
    }
    dict set seen $unit 1
    lassign [path_depth $pe] cells bufs units
    say [format "  %9.1f %3d %3d  %-36s %s\n%57s %s" [get_property $pe slack] $cells \
      $bufs $unit [get_full_name [get_property $pe startpoint]] "" \
      [get_full_name [get_property $pe endpoint]]]
  }
  say "failing $kind endpoints by start and end instance path (count, worst slack ps):"
  set rows {}
  dict for {key val} $groups {
    lappend rows [list {*}$val {*}$key]
  }
  foreach row [lsort -real -index 1 $rows] {
    lassign $row n wslack from to
    say [format "  %6d %9.1f  %s -> %s" $n $wslack $from $to]
  }
  return [llength $failing]
}

# Setup and hold (and, with async set, recovery and removal) at every corner. Returns the number
# of failing endpoints over all sections.
proc elb_check_sections {checks async} {
  set all_failing 0
  foreach corner [elb_corners] {
    lassign $corner label scene_args
    foreach check $checks {
      set ends [find_timing_paths -path_delay $check {*}$scene_args -group_path_count 10000000 \
        -endpoint_path_count 1 -sort_by_slack]
      set data {}
      set asyn {}
      foreach pe $ends {
        if {[$pe check_role] in {recovery removal}} {
          lappend asyn $pe
        } else {
          lappend data $pe
        }
      }
      set kind [expr {$check eq "max" ? "setup" : "hold"}]
      incr all_failing [elb_section $kind $check $label $data]
      if {$async} {
        set kind [expr {$check eq "max" ? "recovery" : "removal"}]
        incr all_failing [elb_section $kind $check $label $asyn]
      }
    }
  }
  return $all_failing
}

# Port budgets: the input and output delays of every port, read back from the constraints as
# OpenSTA holds them (write_sdc), grouped by direction, clock and value, and every port that lacks
# a maximum or a minimum delay (rise and fall) against a clock. Clock ports and ports held by
# case analysis take none. Returns the number of ports without a full set of delays.
proc elb_port_budgets {sdc_file} {
  write_sdc -no_timestamp $sdc_file
  set f [open $sdc_file]
  set text [read $f]
  close $f
  set have [dict create]
  set values [dict create]
  set exempt [dict create]
  foreach line [split $text "\n"] {
    if {[regexp {^create_clock .*\[get_ports \{([^\}]*)\}\]} $line -> names] ||
        [regexp {^set_case_analysis \S+ \[get_ports \{([^\}]*)\}\]} $line -> names]} {
      foreach name $names {
        dict set exempt $name 1
      }
      continue
    }
    if {![regexp {^set_(input|output)_delay (-?[0-9.]+) (.*)\[get_ports \{([^\}]*)\}\]$} $line \
      -> dir value opts names]} {
      continue
    }
    if {![regexp {\-clock \[get_clocks \{([^\}]*)\}\]} $opts -> clk]} {
      set clk "-"
    }
    set minmax {}
    foreach mm {min max} {
      if {[string first "-$mm " $opts] >= 0} {
        lappend minmax $mm
      }
    }
    if {$minmax eq {}} {
      set minmax {min max}
    }
    set rf {}
    foreach edge {rise fall} {
      if {[string first "-$edge " $opts] >= 0} {
        lappend rf $edge
      }
    }
    if {$rf eq {}} {
      set rf {rise fall}
    }
    foreach name $names {
      foreach mm $minmax {
        foreach edge $rf {
          dict set have $name "$mm $edge" 1
          dict set values $name $mm [list $clk [format %.1f $value]]
        }
      }
    }
  }
  set groups [dict create]
  set missing {}
  set nports 0
  foreach port [concat [all_inputs] [all_outputs]] {
    set name [get_full_name $port]
    if {[dict exists $exempt $name]} {
      continue
    }
    incr nports
    set dir [get_property $port direction]
    set full 1
    foreach combo {{max rise} {max fall} {min rise} {min fall}} {
      if {![dict exists $have $name] || ![dict exists [dict get $have $name] $combo]} {
        set full 0
      }
    }
    if {!$full} {
      lappend missing "$dir $name"
      continue
    }
    lassign [dict get $values $name max] clk vmax
    lassign [dict get $values $name min] clk_min vmin
    dict lappend groups [list $dir $clk $vmax $vmin] $name
  }
  say "\n==== port budgets ===="
  say "ports with delays to check: $nports (clock ports and ports held by case analysis excluded)"
  say "delay per direction and clock (max / min ps, ports, first port):"
  foreach key [lsort [dict keys $groups]] {
    lassign $key dir clk vmax vmin
    set names [dict get $groups $key]
    say [format "  %-6s %-10s %9s / %-7s %6d  %s" $dir $clk $vmax $vmin [llength $names] \
      [lindex $names 0]]
  }
  say "ports without a maximum and minimum delay: [llength $missing]"
  foreach row [lrange $missing 0 49] {
    say "  $row"
  }
  return [llength $missing]
}
