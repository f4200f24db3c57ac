# Clock-domain crossing constraints of Elbe-DDRC, sourced by the top-level and the unit SDC.
# The domains meet only inside the common crossing cells (elb_fifo_async, elb_sync_bit,
# elb_sync_pulse, elb_sync_reqack, elb_rst_sync). Every other path between two clocks is bounded
# to 0 ps, so that a crossing made outside those cells shows as a setup violation. The paths that
# leave or enter a crossing cell are bounded with clock latency ignored (the delay of the data
# path alone): FIFO storage and request payloads, which the cells hold stable for longer than one
# destination period before the synchronized pointer or request announces them, to one period of
# the capturing clock; Gray pointers to the smaller of the two periods (elb_cdc_fifo gives the
# reason). Hold is not checked between asynchronous clocks (no phase relation); the synchronizer
# flops tolerate any arrival.
# Instance names follow the flow's netlist: kept modules are separated by '/', flattened ones by
# '.'; a pattern's '?' stands for one character, so brackets never need escaping.

# Cells whose full instance path matches a pattern (empty list when none). The path is matched
# whole, not level by level as get_cells -hierarchical does, so that one pattern serves the
# flow's netlist (one level, hierarchical names) and the assembled units (kept hierarchy). The
# names are read once per sourcing of this file.
unset -nocomplain ::elb_cdc_objs ::elb_cdc_names
proc elb_cdc_cells {pattern} {
  if {![info exists ::elb_cdc_names]} {
    set ::elb_cdc_objs [get_cells -hierarchical *]
    set ::elb_cdc_names {}
    foreach cell $::elb_cdc_objs {
      lappend ::elb_cdc_names [get_full_name $cell]
    }
  }
  set cells {}
  foreach i [lsearch -all -glob $::elb_cdc_names $pattern] {
    lappend cells [lindex $::elb_cdc_objs $i]
  }
  return $cells
}

# Every pair of distinct clocks: setup bounded to 0 ps (a crossing outside the common cells
# fails), hold not checked.
proc elb_cdc_blanket {clocks} {
  foreach from $clocks {
    foreach to $clocks {
      if {$from ne $to} {
        set_max_delay 0 -from [get_clocks $from] -to [get_clocks $to]
        set_false_path -hold -from [get_clocks $from] -to [get_clocks $to]
      }
    }
  }
}

# Launch cells of a crossing, bounded to one period of the capturing clock.
proc elb_cdc_launch {cells to_clock period} {
  if {[llength $cells] > 0} {
    set_max_delay $period -ignore_clock_latency -from $cells -to [get_clocks $to_clock]
  }
}

# Asynchronous FIFO instance inst (a pattern): storage, parity and write pointer are written in
# wr_clock and read in rd_clock; the read pointer goes back to wr_clock.
# Storage and parity: an entry is written one write edge before the write pointer that announces
# it, and read only after that pointer has passed the read side's synchronizer, so it has to
# settle within one read period.
# Pointers, in both directions: a Gray pointer changes one bit per edge of its launching clock.
# Each bit's path is bounded to the smaller of the two periods: the bits of two successive
# values then arrive within one launching period of each other, and each arrival lands within one
# capturing period, so the first synchronizer stage samples the old or the new value of at most
# one changing bit, never a mix of two changes (a pointer that is not Gray at the capture would
# show the FIFO fuller or emptier than it is). The top bit of a Gray pointer equals the top bit of
# its binary pointer and synthesis may keep one flop for both, so the binary pointers count as
# launch cells too (their other paths stay in their own clock).
proc elb_cdc_fifo {inst wr_clock wr_period rd_clock rd_period} {
  set data [concat [elb_cdc_cells $inst*mem_q*] [elb_cdc_cells $inst*par_q*]]
  set wr_ptr [concat [elb_cdc_cells $inst*wr_gray_q*] [elb_cdc_cells $inst*wr_bin_q*]]
  set rd_ptr [concat [elb_cdc_cells $inst*rd_gray_q*] [elb_cdc_cells $inst*rd_bin_q*]]
  if {[llength $data] == 0 || [llength $wr_ptr] == 0 || [llength $rd_ptr] == 0} {
    error "elb_cdc: no asynchronous FIFO storage or pointer cells match $inst"
  }
  set ptr_period [expr {min($wr_period, $rd_period)}]
  elb_cdc_launch $data $rd_clock $rd_period
  elb_cdc_launch $wr_ptr $rd_clock $ptr_period
  elb_cdc_launch $rd_ptr $wr_clock $ptr_period
}

# Request/acknowledge handshake instance inst: request level and payload from src_clock, the
# acknowledge level and response payload back from dst_clock.
proc elb_cdc_reqack {inst src_clock src_period dst_clock dst_period} {
  set src_side [concat [elb_cdc_cells $inst*src_req_q*] [elb_cdc_cells $inst*src_req_level_q*]]
  if {[llength $src_side] == 0} {
    error "elb_cdc: no request/acknowledge cells match $inst"
  }
  elb_cdc_launch $src_side $dst_clock $dst_period
  elb_cdc_launch [concat [elb_cdc_cells $inst*dst_rsp_q*] [elb_cdc_cells $inst*dst_ack_level_q*]] \
    $src_clock $src_period
}

# Toggle synchronizer instance inst (elb_sync_pulse): the source toggle flop crosses.
proc elb_cdc_pulse {inst src_clock dst_clock dst_period} {
  set cells [elb_cdc_cells $inst*src_toggle_q*]
  if {[llength $cells] == 0} {
    error "elb_cdc: no pulse synchronizer cells match $inst"
  }
  elb_cdc_launch $cells $dst_clock $dst_period
}

# Level synchronizer instance inst (elb_sync_bit) in to_clock, fed from from_clock: the path into
# its first stage is the crossing.
proc elb_cdc_level {inst from_clock to_clock to_period} {
  set cells [elb_cdc_cells $inst*sync_q*]
  if {[llength $cells] == 0} {
    error "elb_cdc: no level synchronizer cells match $inst"
  }
  set_max_delay $to_period -ignore_clock_latency -from [get_clocks $from_clock] -to $cells
}

# Reset synchronizers (elb_rst_sync) under prefix: the asynchronous assertion may come from any
# domain (a reset input, or the core reset into an aclk synchronizer); their release is timed
# in their own clock (recovery and removal at the flops it clears). The paths into them from
# every clock and from the reset inputs delayed against a clock are false.
proc elb_cdc_rst_sync {prefix clocks} {
  set cells [elb_cdc_cells $prefix*rst_sync?*]
  if {[llength $cells] > 0} {
    foreach clk $clocks {
      set_false_path -from [get_clocks $clk] -to $cells
    }
  }
  return [llength $cells]
}

# The crossings of one port front end (elb_port_cdc) under prefix, between its aclk and
# core_clk.
proc elb_cdc_port {prefix aclk_name aclk_period core_name core_period} {
  foreach f {u_aw_fifo u_ar_fifo u_w_fifo} {
    elb_cdc_fifo $prefix*u_cdc?$f? $aclk_name $aclk_period $core_name $core_period
  }
  foreach f {u_b_fifo u_r_fifo} {
    elb_cdc_fifo $prefix*u_cdc?$f? $core_name $core_period $aclk_name $aclk_period
  }
  elb_cdc_pulse $prefix*u_cdc?u_perr_sync? $aclk_name $core_name $core_period
  foreach s {u_port_en_sync u_hold_sync u_hold_ack_sync} {
    elb_cdc_level $prefix*u_cdc?$s? $core_name $aclk_name $aclk_period
  }
  foreach s {u_idle_sync u_busy_sync u_stop_req_sync} {
    elb_cdc_level $prefix*u_cdc?$s? $aclk_name $core_name $core_period
  }
}
