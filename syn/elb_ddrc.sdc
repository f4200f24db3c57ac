# Timing constraints of elb_ddrc at the clocks of the requirements: core_clk 400 MHz (also the
# DFI clock), aclk[p] 500 MHz per AXI port, pclk 100 MHz. ASAP7 units: ps and fF.
# The same file serves both configurations: the number of AXI ports and the per-port widths of
# the flattened AXI buses are read from the netlist. Periods and port budgets are in
# syn/elb_budget.tcl: every input and output is delayed by 30 % of its clock's period (maximum)
# and 0 ps (minimum), so setup and hold are checked at every port.

source $::env(ELB_SYN_DIR)/elb_budget.tcl

# ------------------------------------------------------------------------------------------------
# Clocks
# ------------------------------------------------------------------------------------------------
create_clock -name core_clk -period $core_period [get_ports core_clk]
create_clock -name pclk -period $apb_period [get_ports pclk]

# aclk is one bit per AXI port, aclk[p] clocks port p.
set np 0
set elb_periods [dict create core_clk $core_period pclk $apb_period]
foreach clk_port [get_ports {aclk*}] {
  if {![regexp {\[([0-9]+)\]$} [get_full_name $clk_port] -> p]} {
    set p 0
  }
  create_clock -name aclk_$p -period $axi_period $clk_port
  dict set elb_periods aclk_$p $axi_period
  incr np
}

# ------------------------------------------------------------------------------------------------
# Clock domain crossings
# ------------------------------------------------------------------------------------------------
# Bounded, not cut (syn/elb_cdc.tcl): a path between two clocks is allowed only where it leaves or
# enters a common crossing cell, and there it is bounded to one period of the capturing clock.
source $::env(ELB_SYN_DIR)/elb_cdc.tcl
elb_cdc_blanket [dict keys $elb_periods]
for {set p 0} {$p < $np} {incr p} {
  elb_cdc_port "g_port?$p?.u_port" aclk_$p $axi_period core_clk $core_period
}
elb_cdc_reqack u_regs*u_sync? pclk $apb_period core_clk $core_period
if {[elb_cdc_rst_sync "" [dict keys $elb_periods]] == 0} {
  error "elb_ddrc.sdc: no reset synchronizer cells found"
}

# ------------------------------------------------------------------------------------------------
# Inputs and outputs
# ------------------------------------------------------------------------------------------------
proc elb_io_delay {clk period ports} {
  if {[llength $ports] == 0} {
    return
  }
  set in_ports {}
  set out_ports {}
  foreach port $ports {
    if {[lsearch -exact $::elb_input_names [get_full_name $port]] >= 0} {
      lappend in_ports $port
    } else {
      lappend out_ports $port
    }
  }
  set delay [expr {$::io_share * $period}]
  if {[llength $in_ports] > 0} {
    set_input_delay -max $delay -clock $clk $in_ports
    set_input_delay -min $::io_min_delay -clock $clk $in_ports
  }
  if {[llength $out_ports] > 0} {
    set_output_delay -max $delay -clock $clk $out_ports
    set_output_delay -min $::io_min_delay -clock $clk $out_ports
  }
}

set elb_input_names {}
foreach port [all_inputs] {
  lappend elb_input_names [get_full_name $port]
}

set clock_ports [get_ports {core_clk pclk aclk*}]
set reset_ports [get_ports {core_rst_n presetn aresetn*}]

# AXI ports: bus s_axi_<x> holds NP equal bit ranges, port p in bits [p*W, (p+1)*W-1], each
# timed against its own aclk_<p>.
set axi_bits [dict create]
foreach port [get_ports {s_axi_*}] {
  set name [get_full_name $port]
  if {[regexp {^(.*)\[([0-9]+)\]$} $name -> base idx]} {
    dict lappend axi_bits $base [list $idx $port]
  } else {
    dict lappend axi_bits $name [list 0 $port]
  }
}
for {set p 0} {$p < $np} {incr p} {
  set port_bits {}
  dict for {base bits} $axi_bits {
    set width [expr {[llength $bits] / $np}]
    foreach bit $bits {
      set idx [lindex $bit 0]
      if {$idx >= $p * $width && $idx < ($p + 1) * $width} {
        lappend port_bits [lindex $bit 1]
      }
    }
  }
  elb_io_delay aclk_$p $axi_period $port_bits
}

# APB4 slave: pclk domain.
set apb_ports [get_ports {paddr* psel penable pwrite pwdata* pstrb* pprot* prdata* pready pslverr}]
elb_io_delay pclk $apb_period $apb_ports

# Everything else is in core_clk: DFI, PHY delay taps, Q-channel, faults, interrupt, test mode.
set core_ports {}
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  if {[string match {s_axi_*} $name]} {
    continue
  }
  if {[lsearch -exact [concat $clock_ports $reset_ports $apb_ports] $port] >= 0} {
    continue
  }
  lappend core_ports $port
}
elb_io_delay core_clk $core_period $core_ports

# Resets: each is asserted asynchronously and released through elb_rst_sync in its domain (the
# core reset in u_core_rst_sync, the AXI reset inside the port front end, the APB reset inside
# the register block). The raw reset inputs reach only the asynchronous clear of those
# synchronizers (whose paths are false, syn/elb_cdc.tcl) and their scan bypass (case analysis
# below); any other path from them is timed against their clock. The release is timed from the
# synchronizer's last flop to every flop it clears (recovery and removal).
elb_io_delay core_clk $core_period [get_ports core_rst_n]
elb_io_delay pclk $apb_period [get_ports presetn]
foreach port [get_ports {aresetn*}] {
  if {![regexp {\[([0-9]+)\]$} [get_full_name $port] -> p]} {
    set p 0
  }
  elb_io_delay aclk_$p $axi_period $port
}

# Scan is not timed by this flow: test_mode is held low in functional operation, which opens the
# reset synchronizers and leaves the clock gates to their functional enables.
set_case_analysis 0 [get_ports test_mode]

# Electrical environment of the ports.
set driven_ports {}
foreach port [all_inputs] {
  if {[lsearch -exact $clock_ports $port] < 0} {
    lappend driven_ports $port
  }
}
set_driving_cell -lib_cell $io_drive_cell $driven_ports
set_load $io_load [all_outputs]
