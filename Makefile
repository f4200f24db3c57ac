# Elbe-DDRC build, lint, test and implementation entry points.
#   make lint                                  Verilator -Wall and slang on both configurations,
#                                              Verible format check
#   make test CFG=<cfg> TEST=<test> SEED=<n>   one top-level test
#   make regress                               the CI test list on fixed seeds, both configurations
#   make regress-build                         every binary the CI lists need (one make -j)
#   make regress-unit                          the unit testbench list alone
#   make regress-long                          further seeds and the model self-test (not CI)
#   make utest UTEST=<name> SEED=<n>           one unit testbench (dv/unit/<name>/)
#   make elab                                  Yosys (read_slang) elaboration checks, both configs
#   make coverage                              functional coverage over the CI list (not CI)
#   make synth CFG=<cfg> / make pnr CFG=<cfg>  ASAP7 synthesis / place and route unit by unit
# Build output goes to build/<user>/<cfg>/, so several users can build side by side.

SHELL := /bin/bash
CFGS := vision_main dashcam_lite
CFG ?= vision_main
TEST ?= smoke
SEED ?= 1
UTEST ?= fifo_async
BUILD_USER ?= $(if $(USER),$(USER),default)
BUILD_ROOT ?= build/$(BUILD_USER)
BDIR = $(BUILD_ROOT)/$(CFG)
NPROC := $(shell nproc 2>/dev/null || echo 2)
export TMPDIR ?= /tmp

RTL_F := rtl/elb_ddrc.f
DV_F := dv/dv.f
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format

# Sources checked by the format check: every hand-written SystemVerilog file of the project.
SIM_SRCS := $(shell find rtl dv lint -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.vlt')
FORMAT_SRCS := $(shell find rtl dv -name '*.sv' -o -name '*.svh' | grep -v '/elb_reg_pkg.sv$$' | sort)

VL_LINT_FLAGS := --lint-only -Wall --top-module elb_ddrc lint/verilator.vlt
# Simulators are verilated here and compiled by a sub-make that takes its jobs from this make's
# jobserver, so several builds in parallel (make -j N, as the regression runs them) never run
# more than N compiler jobs together. Without -j a single build uses NPROC compiler jobs.
# C++ optimization, chosen by measured build plus run time (doc/integration.rst): -O1 on the
# per-cycle code, -O0 on the construction and initialization code that runs once.
VL_SIM_FLAGS := --cc --exe --main --timing --assert --verilate-jobs 1 \
  -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique lint/verilator.vlt
VL_UNIT_FLAGS := --cc --exe --main --timing --assert --verilate-jobs 1 -Wno-fatal \
  --timescale 1ps/1ps
OPT_SIM ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
SUBMAKE_J = $(if $(filter -j%,$(MAKEFLAGS)),,-j$(NPROC))
.PHONY: all lint lint-verilator lint-slang lint-format test regress regress-build regress-long \
  regress-unit utest utest-build elab coverage synth pnr clean

all: lint regress elab

# ------------------------------------------------------------------------------------------------
# Lint
# ------------------------------------------------------------------------------------------------
# One target per configuration, so that make -j runs them side by side.
lint: lint-verilator lint-slang lint-format

lint-verilator: $(addprefix lint-verilator-,$(CFGS))

lint-slang: $(addprefix lint-slang-,$(CFGS))

lint-verilator-%:
	@echo "lint: verilator -Wall CFG=$*"
	@$(VERILATOR) $(VL_LINT_FLAGS) -f $(RTL_F) -GCFG_NAME='"$*"'

lint-slang-%:
	@echo "lint: slang CFG=$*"
	@$(SLANG) -f $(RTL_F) --top elb_ddrc -G CFG_NAME='"$*"' -Werror -q \
	  $$(sed -n 's/^slang-waiver: \([^ ]*\).*/\1/p' lint/slang_waivers.txt)

lint-format:
	@echo "lint: verible format check on $(words $(FORMAT_SRCS)) files"
	@$(VERIBLE_FORMAT) --flagfile=lint/verible.flags --verify --inplace $(FORMAT_SRCS)

# ------------------------------------------------------------------------------------------------
# Simulation
# ------------------------------------------------------------------------------------------------
# One simulator per configuration, build/<user>/<cfg>/sim/Velb_tb_top. A failed build leaves no
# binary, so a test list never runs a stale one.
$(BUILD_ROOT)/%/sim/Velb_tb_top: $(SIM_SRCS)
	@rm -f $@; mkdir -p $(@D)
	@echo "build: simulator CFG=$*"
	@$(VERILATOR) $(VL_SIM_FLAGS) $(VL_EXTRA) --top-module elb_tb_top -f $(RTL_F) -f $(DV_F) \
	  -GCFG_NAME='"$*"' -Mdir $(@D) -o Velb_tb_top > $(@D)/build.log 2>&1 || \
	  { tail -40 $(@D)/build.log; exit 1; }
	+@$(MAKE) -s $(SUBMAKE_J) -C $(@D) -f Velb_tb_top.mk $(OPT_SIM) Velb_tb_top \
	  >> $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

# One unit testbench, build/<user>/unit/<name>/Vtb.
$(BUILD_ROOT)/unit/%/Vtb: $(SIM_SRCS)
	@rm -f $@; mkdir -p $(@D)
	@echo "build: unit testbench $*"
	@$(VERILATOR) $(VL_UNIT_FLAGS) --top-module tb_$* -f dv/unit/$*/files.f \
	  -Mdir $(@D) -o Vtb > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }
	+@$(MAKE) -s $(SUBMAKE_J) -C $(@D) -f Vtb_$*.mk $(OPT_SIM) Vtb \
	  >> $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

test: $(BDIR)/sim/Velb_tb_top
	@mkdir -p $(BDIR)/run
	cd $(BDIR)/run && ../sim/Velb_tb_top +TEST=$(TEST) +SEED=$(SEED) +CFG=$(CFG) \
	  +verilator+seed+$(SEED) +verilator+rand+reset+2 $(PLUSARGS)

# The binaries a test list needs: the first column of each row names a configuration (top-level
# list) or a unit testbench (unit list).
list_keys = $(shell sed -e 's/\#.*//' $(1) | awk 'NF {print $$1}' | sort -u)
sim_bins = $(foreach c,$(call list_keys,$(1)),$(BUILD_ROOT)/$(c)/sim/Velb_tb_top)
unit_bins = $(foreach n,$(call list_keys,$(1)),$(BUILD_ROOT)/unit/$(n)/Vtb)

# Builds every binary of a pair of lists in one make -j NPROC (vision_main first: it is the longest
# build), then runs the top-level list and the unit list, each NPROC runs at a time. Both lists
# run even when a build or the first list fails; a test without its binary fails.
define run_lists
	@rc=0; t0=$$SECONDS; \
	  $(MAKE) -s -k -j$(NPROC) --no-print-directory \
	    $(filter %/vision_main/sim/Velb_tb_top,$(call sim_bins,$(1))) \
	    $(filter-out %/vision_main/sim/Velb_tb_top,$(call sim_bins,$(1))) \
	    $(call unit_bins,$(2)) || rc=1; \
	  echo "regress: builds $$((SECONDS - t0)) s on $(NPROC) jobs"; \
	  ELB_JOBS=$(NPROC) bash dv/tests/run_list.sh $(1) $(BUILD_ROOT) || rc=1; \
	  ELB_JOBS=$(NPROC) bash dv/unit/run_units.sh $(2) $(BUILD_ROOT) || rc=1; \
	  echo "regress: total $$((SECONDS - t0)) s"; exit $$rc
endef

# Every binary of the CI lists, vision_main first (the longest build). `.ci/run` builds them in
# one make -j together with lint and elab, so that all of them share one jobserver.
REGRESS_BINS = $(filter %/vision_main/sim/Velb_tb_top,$(call sim_bins,dv/tests/ci_tests.txt)) \
  $(filter-out %/vision_main/sim/Velb_tb_top,$(call sim_bins,dv/tests/ci_tests.txt)) \
  $(call unit_bins,dv/unit/unit_tests.txt)

regress-build: $(REGRESS_BINS)

# The CI lists: "<cfg> <test> <seed>" per line in dv/tests/ci_tests.txt, "<name> <seed>" per
# line in dv/unit/unit_tests.txt.
regress:
	$(call run_lists,dv/tests/ci_tests.txt,dv/unit/unit_tests.txt)

# Further seeds and the device model's self-test, outside CI.
regress-long:
	$(call run_lists,dv/tests/long_tests.txt,dv/unit/unit_tests_long.txt)

regress-unit:
	@$(MAKE) -s -k -j$(NPROC) --no-print-directory $(call unit_bins,dv/unit/unit_tests.txt); \
	  ELB_JOBS=$(NPROC) bash dv/unit/run_units.sh dv/unit/unit_tests.txt $(BUILD_ROOT)

utest: $(BUILD_ROOT)/unit/$(UTEST)/Vtb
	$(BUILD_ROOT)/unit/$(UTEST)/Vtb +SEED=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2

utest-build: $(BUILD_ROOT)/unit/$(UTEST)/Vtb

# Functional coverage (not in CI): the CI top-level list (or COV_LIST) on simulators built with
# Verilator's --coverage-user (build/<user>/cov/), the data files of all runs merged by
# verilator_coverage, and every cover point's and cross's bins hit and missed printed from the
# merged file. Fails when a run fails or no covergroup data comes out.
COV_ROOT = $(BUILD_ROOT)/cov
COV_LIST ?= dv/tests/ci_tests.txt

coverage:
	@rc=0; rm -f $(COV_ROOT)/regress/run_*/coverage.dat; \
	  $(MAKE) -s -k -j$(NPROC) --no-print-directory BUILD_ROOT=$(COV_ROOT) VL_EXTRA=--coverage-user \
	    $(patsubst $(BUILD_ROOT)/%,$(COV_ROOT)/%,$(call sim_bins,$(COV_LIST))) || rc=1; \
	  ELB_JOBS=$(NPROC) bash dv/tests/run_list.sh $(COV_LIST) $(COV_ROOT) || rc=1; \
	  verilator_coverage --write $(COV_ROOT)/merged.dat $(COV_ROOT)/regress/run_*/coverage.dat \
	    || rc=1; \
	  python3 dv/cov/cov_report.py $(COV_ROOT)/merged.dat > $(COV_ROOT)/report.txt || rc=1; \
	  cat $(COV_ROOT)/report.txt; \
	  exit $$rc

# ------------------------------------------------------------------------------------------------
# Elaboration check and implementation
# ------------------------------------------------------------------------------------------------
elab: $(addprefix elab-,$(CFGS))

elab-%:
	@mkdir -p $(BUILD_ROOT)/$*/elab
	@echo "elab: yosys read_slang CFG=$*"
	@ELB_CFG=$* ELB_ELAB_STAT=$(BUILD_ROOT)/$*/elab/stat.txt \
	  $(YOSYS) -q -l $(BUILD_ROOT)/$*/elab/elab.log -c syn/elab.tcl \
	  || { tail -30 $(BUILD_ROOT)/$*/elab/elab.log; exit 1; }

synth:
	@bash syn/run_flow.sh synth $(CFG) $(BUILD_ROOT)/$(CFG)/flow

# Layout unit by unit (syn/pnr_units.txt; PNR_UNITS names a subset), from the synthesized netlist.
pnr:
	@bash syn/pnr_units.sh $(CFG) $(BUILD_ROOT)/$(CFG) $(PNR_UNITS)

clean:
	rm -rf $(BUILD_ROOT)
