#!/usr/bin/env bash
# Top-level test on the synthesized netlist: the project's testbench (dv/, Verilator) built
# against the flattened netlist of make gl-models (the netlist on the generated cell models)
# instead of rtl/, then one test run.
# Usage: gl_test.sh <flat_netlist.v> <out_dir> <cfg> <test> <seed>
# Environment: VERILATOR, VL_SIM_FLAGS, OPT_SIM (from the Makefile), NPROC.
# The build takes the RTL packages only (the testbench reads the configuration from them) and
# defines ELB_GL, which leaves out the testbench's probes of RTL-internal signals (coverage and
# test logs, none of them a check of the outputs); the netlist has no CFG_NAME parameter, so
# the testbench's parameter override is not found there (PINNOTFOUND, waived). Verilator has no
# X: every flop of the netlist starts from a random value (+verilator+rand+reset+2, seeded), not
# from X; the start from X is the Icarus check of gl-xcheck.
set -euo pipefail
netlist=$1 out=$2 cfg=$3 test=$4 seed=$5
fail() { echo "gl-test: FAIL: $*"; exit 1; }
[[ -f $netlist ]] || fail "flattened netlist missing: $netlist (make gl-models)"
mkdir -p "$out/sim" "$out/run"
# The RTL packages in file-list order (elb_pkg first, the others import it).
pkgs=$(grep -h -E '^\+incdir|_pkg\.sv$' rtl/elb_ddrc.f rtl/*/*.f | tr '\n' ' ')
t0=$SECONDS
rm -f "$out/sim/Velb_tb_top"
# shellcheck disable=SC2086
${VERILATOR:-verilator} ${VL_SIM_FLAGS} -Wno-PINNOTFOUND +define+ELB_GL --top-module elb_tb_top \
  $pkgs "$netlist" -f dv/dv.f -GCFG_NAME="\"$cfg\"" -Mdir "$out/sim" -o Velb_tb_top \
  > "$out/sim/build.log" 2>&1 || { tail -40 "$out/sim/build.log"; fail "verilator"; }
t1=$SECONDS
echo "gl-test: verilated in $((t1 - t0)) s"
# shellcheck disable=SC2086
make -s -j"${NPROC:-2}" -C "$out/sim" -f Velb_tb_top.mk ${OPT_SIM:-} Velb_tb_top \
  >> "$out/sim/build.log" 2>&1 || { tail -40 "$out/sim/build.log"; fail "C++ build"; }
t2=$SECONDS
echo "gl-test: C++ build $((t2 - t1)) s"
cd "$out/run"
rc=0
../sim/Velb_tb_top +TEST="$test" +SEED="$seed" +CFG="$cfg" +verilator+seed+"$seed" \
  +verilator+rand+reset+2 2>&1 | tee run.log || rc=1
echo "gl-test: run $((SECONDS - t2)) s"
grep -q "^$test: [1-9][0-9]* passed, 0 failed" run.log || rc=1
[[ $rc == 0 ]] && echo "gl-test: PASS ($test, $cfg netlist)" || fail "$test on the $cfg netlist"
