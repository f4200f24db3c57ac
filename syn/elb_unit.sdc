# Timing constraints of one unit of elb_ddrc laid out on its own (syn/pnr_unit.sh), at the
# clocks of the requirements: core_clk 400 MHz on the unit's clk port, aclk 500 MHz on aclk,
# pclk 100 MHz on pclk. ASAP7 units: ps and fF. One file serves every unit: the clocks and the
# interfaces are found by the port names the units share.
# Every input and output is delayed against its clock by the same share of the period as at the
# top (syn/elb_ddrc.sdc): a path between two units, cut at the unit's port, keeps that share of
# the period on each side. The unit's crossings are bounded as at the top (syn/elb_cdc.tcl).

set core_period 2500
set axi_period 2000
set apb_period 10000
set io_share 0.3
set io_drive_cell BUFx2_ASAP7_75t_R
set io_load 3.9

# ------------------------------------------------------------------------------------------------
# Clocks
# ------------------------------------------------------------------------------------------------
set elb_periods [dict create]
foreach {port clk period} [list clk core_clk $core_period aclk aclk_0 $axi_period \
  pclk pclk $apb_period] {
  if {[llength [get_ports -quiet $port]] > 0} {
    create_clock -name $clk -period $period [get_ports $port]
    dict set elb_periods $clk $period
  }
}
if {[dict size $elb_periods] == 0} {
  error "elb_unit.sdc: the unit has no clock port (clk, aclk or pclk)"
}

# ------------------------------------------------------------------------------------------------
# Clock domain crossings: the port front end (aclk, core_clk) and the register block (pclk,
# core_clk) are the only units with two clocks.
# ------------------------------------------------------------------------------------------------
source $::env(ELB_SYN_DIR)/elb_cdc.tcl
elb_cdc_blanket [dict keys $elb_periods]
if {[dict exists $elb_periods aclk_0] && [dict exists $elb_periods core_clk]} {
  elb_cdc_port "" aclk_0 $axi_period core_clk $core_period
}
if {[dict exists $elb_periods pclk] && [dict exists $elb_periods core_clk]} {
  elb_cdc_reqack *u_sync? pclk $apb_period core_clk $core_period
}
elb_cdc_rst_sync "" [dict keys $elb_periods]

# ------------------------------------------------------------------------------------------------
# Inputs and outputs
# ------------------------------------------------------------------------------------------------
set clock_ports [get_ports -quiet {clk aclk pclk}]
set reset_ports [get_ports -quiet {rst_n aresetn presetn}]
set apb_names {paddr* psel penable pwrite pwdata* pstrb* pprot* prdata* pready pslverr}
set scan_ports [get_ports -quiet {test_mode test_mode_i}]

proc elb_unit_io {clk period ports} {
  set delay [expr {$::io_share * $period}]
  foreach port $ports {
    if {[get_property $port direction] eq "input"} {
      set_input_delay $delay -clock $clk $port
    } else {
      set_output_delay $delay -clock $clk $port
    }
  }
}

set axi_ports [get_ports -quiet {s_axi_*}]
set apb_ports [get_ports -quiet $apb_names]
if {[llength $axi_ports] > 0} {
  elb_unit_io aclk_0 $axi_period $axi_ports
}
if {[llength $apb_ports] > 0} {
  elb_unit_io pclk $apb_period $apb_ports
}
set skip [concat $clock_ports $reset_ports $axi_ports $apb_ports $scan_ports]
set core_ports {}
foreach port [concat [all_inputs] [all_outputs]] {
  if {[lsearch -exact $skip $port] < 0} {
    lappend core_ports $port
  }
}
if {[llength $core_ports] > 0} {
  if {![dict exists $elb_periods core_clk]} {
    error "elb_unit.sdc: ports without a clock port to time them against"
  }
  elb_unit_io core_clk $core_period $core_ports
}

# Resets: released through elb_rst_sync in their domain, as at the top; the paths from the raw
# reset inputs are false.
foreach port $reset_ports {
  set name [get_full_name $port]
  set clk [dict get {rst_n core_clk aresetn aclk_0 presetn pclk} $name]
  if {[dict exists $elb_periods $clk]} {
    set_input_delay [expr {$io_share * [dict get $elb_periods $clk]}] -clock $clk $port
  }
}
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}

# Scan is not timed by this flow: test mode is held low in functional operation.
foreach port $scan_ports {
  set_case_analysis 0 $port
}

set driven_ports {}
foreach port [all_inputs] {
  if {[lsearch -exact $clock_ports $port] < 0} {
    lappend driven_ports $port
  }
}
set_driving_cell -lib_cell $io_drive_cell $driven_ports
set_load $io_load [all_outputs]
