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
#   make coverage                              line, branch and cover-point coverage of the
#                                              CI runs (after make regress; a CI part)
#   make formal                                SymbiYosys proofs of dv/formal (k-induction)
#   make mutants                               the planted-fault table of dv/mutants
#   make synth CFG=<cfg> / make pnr CFG=<cfg>  ASAP7 synthesis / place and route unit by unit
#   make sta CFG=<cfg>                         timing of the units' layouts assembled (after pnr)
#   make gl                                    gate-level checks of the dashcam_lite netlist of
#                                              make synth (gl-models, gl-xcheck, gl-test; not CI)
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
SIM_SRCS := $(shell find rtl dv lint -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.vlt' \
  -o -name '*.cpp')
FORMAT_SRCS := $(shell find rtl dv -name '*.sv' -o -name '*.svh' | grep -v '/elb_reg_pkg.sv$$' | sort)

# CPU time of each CI step (user, sys and wall seconds of the step and its children, from GNU
# time) is appended to build/<user>/cpu_times.txt, one line "cpu: <step> <user> user <sys> sys
# <wall> wall" per step; without /usr/bin/time the steps run untimed.
CPU_LOG = $(abspath $(BUILD_ROOT))/cpu_times.txt
cpu_time = $(if $(wildcard /usr/bin/time),/usr/bin/time -a -o $(CPU_LOG) \
  -f 'cpu: $(1) %U user %S sys %e wall')

# The lint is a separate Verilator --lint-only pass with elb_ddrc as the top, not the -Wall
# warnings of the simulator build: the testbench's hierarchical references into the design mark
# the signals they read as used, so a -Wall build under elb_tb_top would not report a design
# signal that only the testbench reads (checked with Verilator 5.052).
VL_LINT_FLAGS := --lint-only -Wall --top-module elb_ddrc lint/verilator.vlt
# Simulators are verilated here and compiled by a sub-make that takes its jobs from this make's
# jobserver, so several builds in parallel (make -j N, as the regression runs them) never run
# more than N compiler jobs together. Without -j a single build uses NPROC compiler jobs.
# C++ optimization, chosen by measured build plus run time (doc/integration.rst): -O1 on the
# per-cycle code, -O0 on the construction and initialization code that runs once.
# Every simulator and unit testbench is built with line and user coverage (the coverage target
# reads the data files of the CI runs; dv/cov/coverage.vlt keeps the testbench out of the line
# points). The top-level simulator's loop (dv/tb/elb_tb_main.cpp) writes the data of a failing
# test too.
# Verilator's own threads for the verilation stages that run in parallel (--verilate-jobs).
VL_JOBS ?= 2
# The C++ files of a simulator are concatenated into about VL_GROUPS files (--output-groups): each
# compiler run loads the model's precompiled header (about 130 MB) first, which costs about 1.2 s
# of CPU however small the file, and without groups a simulator has 430 to 540 files, most of
# them small testbench classes.
VL_GROUPS ?= 16
VL_COV_FLAGS := --coverage-line --coverage-user dv/cov/coverage.vlt
VL_SIM_FLAGS := --cc --exe $(CURDIR)/dv/tb/elb_tb_main.cpp --timing --assert \
  --verilate-jobs $(VL_JOBS) --output-groups $(VL_GROUPS) -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique lint/verilator.vlt $(VL_COV_FLAGS)
VL_UNIT_FLAGS := --cc --exe --main --timing --assert --verilate-jobs $(VL_JOBS) \
  --output-groups $(VL_GROUPS) -Wno-fatal --timescale 1ps/1ps $(VL_COV_FLAGS)
OPT_SIM ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
# Unit testbenches built at -O0 instead: those whose compile at -O1 costs far more CPU than
# their runs save (doc/integration.rst, CI time). Verilator's runtime files stay at -O1
# (OPT_GLOBAL), so that ccache compiles them once for every build.
UNIT_O0 ?= rhm init_train
OPT_O0 := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1
unit_opt = $(if $(filter $(1),$(UNIT_O0)),$(OPT_O0),$(OPT_SIM))
SUBMAKE_J = $(if $(filter -j%,$(MAKEFLAGS)),,-j$(NPROC))
.PHONY: all lint lint-verilator lint-slang lint-format test regress regress-build regress-long \
  regress-unit utest utest-build elab coverage formal mutants synth pnr sta clean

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
	@mkdir -p $(BUILD_ROOT); t0=$$SECONDS; \
	  $(call cpu_time,lint verilator $*) \
	  $(VERILATOR) $(VL_LINT_FLAGS) -f $(RTL_F) -GCFG_NAME='"$*"' && \
	  echo "lint: verilator -Wall CFG=$* done in $$((SECONDS - t0)) s"

lint-slang-%:
	@echo "lint: slang CFG=$*"
	@mkdir -p $(BUILD_ROOT); t0=$$SECONDS; \
	  $(call cpu_time,lint slang $*) \
	  $(SLANG) -f $(RTL_F) --top elb_ddrc -G CFG_NAME='"$*"' -Werror -q \
	  $$(sed -n 's/^slang-waiver: \([^ ]*\).*/\1/p' lint/slang_waivers.txt) && \
	  echo "lint: slang CFG=$* done in $$((SECONDS - t0)) s"

# Verible exits 0 on a file it cannot parse (it prints a syntax error and leaves the file
# unchecked), so a syntax error fails the check here.
lint-format:
	@echo "lint: verible format check on $(words $(FORMAT_SRCS)) files"
	@mkdir -p $(BUILD_ROOT); set -o pipefail; $(call cpu_time,lint format) $(VERIBLE_FORMAT) \
	  --flagfile=lint/verible.flags --verify --inplace $(FORMAT_SRCS) 2>&1 | \
	  tee $(BUILD_ROOT)/lint_format.log; \
	  if grep -q 'syntax error' $(BUILD_ROOT)/lint_format.log; then \
	    echo "lint: verible could not parse a file (above)"; exit 1; fi

# ------------------------------------------------------------------------------------------------
# Simulation
# ------------------------------------------------------------------------------------------------
# One simulator per configuration, build/<user>/<cfg>/sim/Velb_tb_top. A failed build leaves no
# binary, so a test list never runs a stale one.
$(BUILD_ROOT)/%/sim/Velb_tb_top: $(SIM_SRCS)
	@rm -f $@; mkdir -p $(@D)
	@echo "build: simulator CFG=$*"
	@t0=$$SECONDS; $(call cpu_time,verilate simulator $*) \
	  $(VERILATOR) $(VL_SIM_FLAGS) $(VL_EXTRA) --top-module elb_tb_top -f $(RTL_F) \
	  -f $(DV_F) -GCFG_NAME='"$*"' -Mdir $(@D) -o Velb_tb_top > $(@D)/build.log 2>&1 || \
	  { tail -40 $(@D)/build.log; exit 1; }; \
	  echo "build: simulator CFG=$* verilated in $$((SECONDS - t0)) s"
	+@t0=$$SECONDS; $(call cpu_time,compile simulator $*) $(MAKE) -s $(SUBMAKE_J) -C $(@D) \
	  -f Velb_tb_top.mk $(OPT_SIM) Velb_tb_top \
	  >> $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }; \
	  echo "build: simulator CFG=$* compiled in $$((SECONDS - t0)) s"

# One unit testbench, build/<user>/unit/<name>/Vtb.
$(BUILD_ROOT)/unit/%/Vtb: $(SIM_SRCS)
	@rm -f $@; mkdir -p $(@D)
	@echo "build: unit testbench $*"
	@$(call cpu_time,verilate unit $*) \
	  $(VERILATOR) $(VL_UNIT_FLAGS) --top-module tb_$* -f dv/unit/$*/files.f \
	  -Mdir $(@D) -o Vtb > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }
	+@$(call cpu_time,compile unit $*) \
	  $(MAKE) -s $(SUBMAKE_J) -C $(@D) -f Vtb_$*.mk $(call unit_opt,$*) Vtb \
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
	$(BUILD_ROOT)/unit/$(UTEST)/Vtb +SEED=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(BUILD_ROOT)/unit/$(UTEST)/coverage_$(SEED).dat

utest-build: $(BUILD_ROOT)/unit/$(UTEST)/Vtb

# Coverage of the CI runs (make regress first): the data file of every run of the top-level list
# (COV_LIST) and of the unit list (COV_UNIT_LIST), merged by verilator_coverage into
# build/<user>/cov/merged.dat; dv/cov/cov_report.py prints line and branch coverage of rtl/ per
# unit and for the whole (at least 90 % of each, exclusions in dv/cov/exclusions.txt, uncovered
# lines and branches in build/<user>/cov/uncovered.txt) and every cover point's bins (a bin never
# hit must be in dv/cov/known_miss.txt). A run without its data file fails the target, unless the
# regression classed it as a known failure that failed as its list entry expects (XFAIL in
# regress/results.txt or unit/results.txt; a unit bench that stops on an error writes no data):
# that run is printed as not counted.
COV_DIR = $(BUILD_ROOT)/cov
COV_LIST ?= dv/tests/ci_tests.txt
COV_UNIT_LIST ?= dv/unit/unit_tests.txt
list_rows = sed -e 's/\#.*//' -e '/^[[:space:]]*$$/d' $(1)

coverage:
	@mkdir -p $(COV_DIR); rc=0; dats=(); \
	  while read -r c t s; do f=$(BUILD_ROOT)/regress/run_$${c}_$${t}_$${s}/coverage.dat; \
	    if [ -s "$$f" ]; then dats+=("$$f"); \
	    elif grep -qx "$$c $$t $$s XFAIL" $(BUILD_ROOT)/regress/results.txt 2>/dev/null; then \
	      echo "coverage: not counted: $$c $$t seed $$s, a known failure (its expected failure, dv/tests/known_fail.txt) without a data file"; \
	    else echo "coverage: no data file of $$c $$t seed $$s ($$f; make regress first)"; rc=1; fi; \
	  done < <($(call list_rows,$(COV_LIST))); \
	  while read -r n s; do f=$(BUILD_ROOT)/unit/$$n/coverage_$$s.dat; \
	    if [ -s "$$f" ]; then dats+=("$$f"); \
	    elif grep -qx "$$n $$s XFAIL" $(BUILD_ROOT)/unit/results.txt 2>/dev/null; then \
	      echo "coverage: not counted: unit $$n seed $$s, a known failure (its expected failure, dv/unit/known_fail.txt) without a data file"; \
	    else echo "coverage: no data file of unit $$n seed $$s ($$f; make regress first)"; rc=1; fi; \
	  done < <($(call list_rows,$(COV_UNIT_LIST))); \
	  [ $${#dats[@]} -gt 0 ] || { echo "coverage: no data files"; exit 1; }; \
	  verilator_coverage --write $(COV_DIR)/merged.dat "$${dats[@]}" || rc=1; \
	  python3 dv/cov/cov_report.py --exclusions dv/cov/exclusions.txt \
	    --known-miss dv/cov/known_miss.txt --uncovered $(COV_DIR)/uncovered.txt \
	    $(COV_DIR)/merged.dat > $(COV_DIR)/report.txt || rc=1; \
	  cat $(COV_DIR)/report.txt; \
	  echo "coverage: $${#dats[@]} data files; report $(COV_DIR)/report.txt"; \
	  exit $$rc

# ------------------------------------------------------------------------------------------------
# Formal proofs and planted faults
# ------------------------------------------------------------------------------------------------
# Every harness of dv/formal, NPROC proofs at a time; fails on any proof that is not PASS.
formal:
	@mkdir -p $(BUILD_ROOT); ELB_JOBS=$(NPROC) $(call cpu_time,formal) \
	  bash dv/formal/run_formal.sh $(BUILD_ROOT)/formal

# Each row of dv/mutants/mutants.txt applied to a copy of the tree and run against its test (or
# shown equivalent by eqy), NPROC jobs at a time; each copy builds only the unit testbench or the
# simulator its rows need. Fails on a survivor that is not waived, a fault not proved equivalent
# and on any error row.
mutants:
	@ELB_JOBS=$(NPROC) python3 dv/mutants/run_mutants.py --build $(BUILD_ROOT)/mutants

# ------------------------------------------------------------------------------------------------
# Elaboration check and implementation
# ------------------------------------------------------------------------------------------------
elab: $(addprefix elab-,$(CFGS))

elab-%:
	@[ -n "$$FLOW_HOME" ] && [ -d "$$FLOW_HOME/platforms/asap7/lib" ] || { echo "elab: FLOW_HOME \
	  must point to the OpenROAD flow folder with the ASAP7 platform (its Liberty files are the \
	  black boxes of the clock gate and the RAM macros)"; exit 1; }
	@mkdir -p $(BUILD_ROOT)/$*/elab
	@echo "elab: yosys read_slang CFG=$*"
	@t0=$$SECONDS; ELB_CFG=$* ELB_ELAB_STAT=$(BUILD_ROOT)/$*/elab/stat.txt \
	  $(call cpu_time,elab $*) $(YOSYS) -q -l $(BUILD_ROOT)/$*/elab/elab.log -c syn/elab.tcl \
	  || { tail -30 $(BUILD_ROOT)/$*/elab/elab.log; exit 1; }; \
	  echo "elab: yosys read_slang CFG=$* done in $$((SECONDS - t0)) s"

synth:
	@bash syn/run_flow.sh synth $(CFG) $(BUILD_ROOT)/$(CFG)/flow

# Layout unit by unit (syn/pnr_units.txt; PNR_UNITS names a subset), from the synthesized netlist.
pnr:
	@bash syn/pnr_units.sh $(CFG) $(BUILD_ROOT)/$(CFG) $(PNR_UNITS)

# Timing of the block assembled from the laid-out units of make pnr (syn/sta_assembled.sh), both
# corners; fails when a unit has no finished layout. STA_SYNTH_UNITS=<names> is a trial only.
sta:
	@bash syn/sta_assembled.sh $(CFG) $(BUILD_ROOT)/$(CFG)

# Gate-level checks of the synthesized netlist (doc/integration.rst, gate-level section). They take
# the netlist of `make synth CFG=$(GL_CFG)` (GL_NETLIST overrides it) and never run synthesis.
GL_CFG ?= dashcam_lite
GL_NETLIST ?= $(BUILD_ROOT)/$(GL_CFG)/flow/results/asap7/elb_ddrc_$(GL_CFG)/base/1_2_yosys.v
GL_DIR = $(BUILD_ROOT)/$(GL_CFG)/gl
GL_FLAT = $(GL_DIR)/models/elb_ddrc_flat.v
.PHONY: gl gl-models gl-xcheck gl-test
gl: gl-xcheck gl-test

# The models, their self-check and the flattened netlist, made again when the netlist changes.
gl-models: $(GL_FLAT)
$(GL_FLAT): $(GL_NETLIST) syn/gl/gl_models.py
	python3 syn/gl/gl_models.py $(GL_NETLIST) $(GL_DIR)/models || { rm -f $@; exit 1; }

# GL_XCHECK_SRC="$(GL_NETLIST) $(GL_DIR)/models/asap7_cells.v" runs the X check on the
# hierarchical netlist and the models instead (doc/integration.rst, gate-level section).
GL_XCHECK_SRC ?= $(GL_FLAT)
gl-xcheck: $(GL_FLAT)
	python3 syn/gl/gl_xcheck.py $(GL_DIR)/xcheck $(GL_XCHECK_SRC)

# The gate-level simulator: no line coverage (it would instrument the gates), C++ at -O0 (the
# build, not the run, is what takes the time on the netlist).
GL_OPT_SIM ?= OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
gl-test: $(GL_FLAT)
	VERILATOR=$(VERILATOR) VL_SIM_FLAGS="$(filter-out $(VL_COV_FLAGS),$(VL_SIM_FLAGS))" \
	  OPT_SIM="$(GL_OPT_SIM)" NPROC=$(NPROC) \
	  bash syn/gl/gl_test.sh $(GL_FLAT) $(GL_DIR)/test \
	  $(GL_CFG) $(TEST) $(SEED)

clean:
	rm -rf $(BUILD_ROOT)
