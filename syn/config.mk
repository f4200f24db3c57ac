# OpenROAD flow settings of elb_ddrc on ASAP7, one file for both configurations and for every
# unit laid out on its own. syn/run_flow.sh sets ELB_CFG, ELB_VERILOG_FILES, ELB_INCLUDE_DIRS and
# ELB_SDC; syn/pnr_unit.sh sets ELB_CFG, ELB_UNIT, ELB_UNIT_TOP, ELB_UNIT_NETLIST and ELB_SDC.
export PLATFORM = asap7
ifeq ($(ELB_UNIT),)
  export DESIGN_NAME = elb_ddrc
  export DESIGN_NICKNAME = elb_ddrc_$(ELB_CFG)
  export VERILOG_FILES = $(ELB_VERILOG_FILES)
  export VERILOG_INCLUDE_DIRS = $(ELB_INCLUDE_DIRS)
  # CFG_NAME is a string parameter: the value reaches slang's -G with its quotes.
  export VERILOG_TOP_PARAMS = CFG_NAME {"$(ELB_CFG)"}
else
  # One unit: its netlist is cut from the synthesized netlist of the whole design, so synthesis
  # is not run again.
  export DESIGN_NAME = $(ELB_UNIT_TOP)
  export DESIGN_NICKNAME = elb_$(ELB_CFG)_$(ELB_UNIT)
  export SYNTH_NETLIST_FILES = $(ELB_UNIT_NETLIST)
endif
export SDC_FILE = $(ELB_SDC)

# Front end and synthesis: slang reads the SystemVerilog; Yosys's own ABC pass inside synth is
# skipped (-noabc), the flow's timing-driven ABC maps the logic afterwards.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = --unroll-limit=1000000
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
# No FSM re-encoding: syn/synth_canonicalize.tcl gives the reason.
export ELB_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
export SYNTH_CANONICALIZE_TCL = $(ELB_SYN_DIR)/synth_canonicalize.tcl
# The flow's synthesis script with its logic mapping run on ELB_ABC_JOBS modules at once
# (syn/synth.tcl, syn/abc_parallel.tcl).
export SYNTH_SCRIPT = $(ELB_SYN_DIR)/synth.tcl
export ADDER_MAP_FILE :=
# ABC's delay target: the fastest clock (aclk, 2.0 ns). The flow cannot read it from the SDC,
# whose periods are variables.
export ABC_CLOCK_PERIOD_IN_PS = 2000

# RAMs above 4,096 bits are ASAP7 macros (rtl/common/elb_ram_macro_*); these are the macros the
# tiling picks for each configuration. A macro missing here stops slang at elaboration.
ifeq ($(ELB_CFG),vision_main)
  ELB_MACROS = fakeregfile_32x46
endif
export ADDITIONAL_LEFS = $(foreach m,$(ELB_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(ELB_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
# The fake macros have no layout.
export GDS_ALLOW_EMPTY = fakeram.* fakeregfile.*
# The flow refuses inferred memories above this size. Every RAM above 4,096 bits goes through the
# RAM wrapper to a macro; what Yosys still infers are the register map's constant tables, which
# elb_regs_file reads by index (ROMs of one 32-bit word per register, mapped to logic: 1,024 rows
# of 32 bits while the map has 513 to 1,024 registers).
export SYNTH_MEMORY_MAX_BITS = 32768

# Corners: slow (WC) for setup and the synthesis mapping, fast (BC) for hold.
export CORNER = WC
export CORNERS = WC BC
# Hold repair, which runs at the slow corner, aims at 20 ps of margin: the reset input (0 ps
# minimum delay, its tree built beside the clock's) otherwise misses removal at the fast corner
# by a few ps (the patrol scrubber's layout: -4.0 ps without the margin, +22.7 ps with it).
export HOLD_SLACK_MARGIN ?= 20
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement: 45 % utilization, or the die syn/pnr_unit.sh sizes for a unit whose
# ports need a longer perimeter.
ifeq ($(ELB_DIE_AREA),)
  export CORE_UTILIZATION = 45
else
  export DIE_AREA = $(ELB_DIE_AREA)
  export CORE_AREA = $(ELB_CORE_AREA)
endif
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2
