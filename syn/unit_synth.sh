#!/usr/bin/env bash
# Fast synthesis of one unit of elb_ddrc for a configuration, outside the OpenROAD flow, to see
# its cells, flops and ABC time per module before a full `make synth`:
#   syn/unit_synth.sh <module> <cfg> <work dir>
# Yosys reads the whole design through read_slang (top elb_ddrc), keeps the hierarchy below the
# first instance of <module>, and maps it as the flow does (synth -noabc without FSM extraction,
# dfflibmap, ABC with the flow's speed script at the core clock, slow-corner RVT Liberty files).
# ELB_ABC_JOBS (default 1) maps that many modules at once in separate Yosys processes
# (syn/abc_parallel.tcl), each with the same ABC command. Prints the ABC time of every module and
# of the whole mapping; the statistics (cells and flops per module), the Yosys
# log and the mapped netlist (for a timing check of the unit) are in the work dir.
set -euo pipefail
if [ $# -ne 3 ]; then
  echo "usage: unit_synth.sh <module> <cfg> <work dir>" >&2
  exit 2
fi
mod=$1
cfg=$2
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow folder}"
mkdir -p "$3"
work=$(cd "$3" && pwd)
jobs=${ELB_ABC_JOBS:-1}
export TMPDIR=/tmp
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=""
files=""
for l in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SIMPLE_RVT_SS_nldm_211120; do
  [ -f "$work/$l.lib" ] || gunzip -c "$lib_dir/asap7sc7p5t_$l.lib.gz" >"$work/$l.lib"
  libs="$libs -liberty $work/$l.lib"
  files="$files $work/$l.lib"
done
seq_lib=$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
libs="$libs -liberty $seq_lib"
files="$files $seq_lib"
printf 'set_driving_cell BUFx2_ASAP7_75t_R\nset_load 3.898\n' >"$work/abc.constr"
cat >"$work/unit.tcl" <<TCL
foreach l [list $files] {
  yosys read_liberty -lib \$l
}
foreach l [glob -nocomplain $lib_dir/fakeregfile_*.lib $lib_dir/fakeram7_*.lib] {
  yosys read_liberty -lib \$l
}
yosys read_slang -f rtl/elb_ddrc.f -D SYNTHESIS --top elb_ddrc -G CFG_NAME="$cfg" \
  --keep-hierarchy --compat=vcs --ignore-assertions --unroll-limit=1000000
set top [lindex [lsort [yosys tee -q -s result.string select -list "$mod*"]] 0]
yosys hierarchy -top \$top
yosys synth -top \$top -noabc -nofsm
yosys dfflibmap -liberty $seq_lib -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7*
yosys opt
yosys setundef -zero
set abc_args [list -script $FLOW_HOME/scripts/abc_speed.script $libs \
  -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -constr $work/abc.constr -D 2500]
set t_abc [clock seconds]
if {$jobs > 1} {
  source $root/syn/abc_parallel.tcl
  elb_abc_parallel $jobs $work/abc $work/abc {*}\$abc_args
  foreach f [lsort [glob $work/abc_*.out]] {
    foreach line [split [read [set ch [open \$f]]] "\n"] {
      if {[regexp {^elb_abc: (\S+) (\S+) s\$} \$line -> m t]} {
        puts "unit_synth: abc \$m \$t s"
      }
    }
    close \$ch
  }
} else {
  foreach m [yosys tee -q -s result.string select -list *] {
    if {[string first / \$m] >= 0} {
      continue
    }
    set t0 [clock seconds]
    yosys cd \$m
    yosys abc {*}\$abc_args
    yosys cd
    puts "unit_synth: abc \$m [expr {[clock seconds] - \$t0}] s"
  }
}
puts "unit_synth: abc of all modules $jobs job(s): [expr {[clock seconds] - \$t_abc}] s"
yosys opt_clean -purge
yosys tee -o $work/stat.txt stat $libs
yosys write_verilog -noattr $work/netlist.v
TCL
cd "$root"
yosys -l "$work/unit.log" -q -c "$work/unit.tcl"
grep "unit_synth: abc" "$work/unit.log" || true
echo "unit_synth: statistics in $work/stat.txt, netlist in $work/netlist.v"
