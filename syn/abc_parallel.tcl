# Yosys's abc pass maps the modules of a hierarchical design one after the other in one process,
# and each module on its own: a module's ABC run reads only that module's gates. elb_abc_parallel
# runs the same abc command, with the same arguments, on groups of modules in separate Yosys
# processes at once, and reads the mapped modules back in place of the unmapped ones. Sourced by
# syn/synth.tcl (the flow's synthesis) and syn/unit_synth.sh, inside Yosys's Tcl.
#
#   elb_abc_parallel <jobs> <work dir> <log prefix> <abc argument> ...
#
# Every module of the design that is not a box is mapped. The modules are dealt to <jobs> groups
# by their cell count, largest first, each to the group with the fewest cells so far; each group
# is written to <work dir>/abc_<k>.il and taken out of the design, mapped by a Yosys of its own
# (elb_abc_group; log <log prefix>_<k>.log, the ABC time of each module in it) and read back.
# Errors when a Yosys process fails, or a module does not come back or keeps an unmapped gate.

set elb_abc_script [file normalize [info script]]

# A module name as one selection argument, Yosys's pattern characters escaped.
proc elb_abc_pattern {name} {
  return [string map {\\ \\\\ [ \\[ ] \\] * \\* ? \\?} $name]
}

proc elb_abc_modules {} {
  return [split [string trim [yosys tee -q -s result.string select -list-mod *]] "\n"]
}

# In the Yosys of one group: maps each module of <in> with abc <args>, writes them to <out>.
proc elb_abc_group {in out args} {
  yosys read_rtlil $in
  foreach mod [elb_abc_modules] {
    set t0 [clock milliseconds]
    yosys abc {*}$args [elb_abc_pattern $mod]
    puts "elb_abc: $mod [format %.1f [expr {([clock milliseconds] - $t0) / 1000.0}]] s"
  }
  yosys write_rtlil $out
}

proc elb_abc_parallel {jobs dir log_prefix args} {
  file mkdir $dir
  set mods [elb_abc_modules]
  set sized {}
  foreach mod $mods {
    set count [yosys tee -q -s result.string select -count "[elb_abc_pattern $mod]/c:*"]
    lappend sized [list $mod [lindex $count 0]]
  }
  for {set k 0} {$k < $jobs} {incr k} {
    set group($k) {}
    set load($k) 0
  }
  foreach row [lsort -integer -decreasing -index 1 $sized] {
    lassign $row mod cells
    set best 0
    for {set k 1} {$k < $jobs} {incr k} {
      if {$load($k) < $load($best)} {
        set best $k
      }
    }
    lappend group($best) $mod
    incr load($best) $cells
  }
  set yosys_exe yosys
  if {[info exists ::env(YOSYS_EXE)] && $::env(YOSYS_EXE) ne ""} {
    set yosys_exe $::env(YOSYS_EXE)
  }
  set chans {}
  for {set k 0} {$k < $jobs} {incr k} {
    if {[llength $group($k)] == 0} {
      continue
    }
    set patterns [lmap mod $group($k) { elb_abc_pattern $mod }]
    yosys select -none
    yosys select {*}$patterns
    yosys write_rtlil -selected $dir/abc_$k.il
    yosys select -clear
    yosys delete {*}$patterns
    set f [open $dir/abc_$k.tcl w]
    puts $f [list source $::elb_abc_script]
    puts $f [list elb_abc_group $dir/abc_$k.il $dir/abc_${k}_mapped.il {*}$args]
    close $f
    puts "elb_abc_parallel: group $k: [llength $group($k)] modules, $load($k) cells\
      (log ${log_prefix}_$k.log)"
    lappend chans $k [open "|[list $yosys_exe -q -l ${log_prefix}_$k.log -c $dir/abc_$k.tcl \
      >& ${log_prefix}_$k.out]" w]
  }
  set failed {}
  foreach {k chan} $chans {
    if {[catch {close $chan} err]} {
      lappend failed "group $k: $err (${log_prefix}_$k.log)"
    }
  }
  if {[llength $failed] > 0} {
    error "elb_abc_parallel: [join $failed {; }]"
  }
  foreach {k chan} $chans {
    yosys read_rtlil $dir/abc_${k}_mapped.il
  }
  set back [elb_abc_modules]
  foreach mod $mods {
    set pattern [elb_abc_pattern $mod]
    if {$mod ni $back} {
      error "elb_abc_parallel: module $mod did not come back from its group"
    }
    set left [lindex [yosys tee -q -s result.string select -count "$pattern/t:\$_*_"] 0]
    if {$left > 0} {
      error "elb_abc_parallel: module $mod keeps $left unmapped gates"
    }
  }
}
