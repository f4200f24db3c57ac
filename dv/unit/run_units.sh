#!/usr/bin/env bash
# Runs the unit testbench list ("<name> <seed>" per line; "#" starts a comment): builds every
# testbench of the list in one make (one jobserver of ELB_JOBS jobs; nothing to do when
# `make regress` has built them), runs the seeds ELB_JOBS at a time, and prints one line per run
# and a closing line "N passed, N failed". A run passes when it exits 0 and prints its summary
# line "<name>: PASS <n> ..." or "<name>: <n> passed, 0 failed" with n above 0. A testbench listed
# in dv/unit/known_fail.txt ("<name> | <expected failure> | <reason>") is run and reported; its
# failure does not fail the list when every failure line of its log matches the expected failure
# (dv/tests/known_fail.py); any other failure, a missing binary (failed build), a crash or a
# time-out fails it. The verdicts go to unit/results.txt, which `make coverage` reads.
set -u
list=$1
broot=$2
known=dv/unit/known_fail.txt
jobs=${ELB_JOBS:-$(nproc 2>/dev/null || echo 2)}
tmo=${ELB_TEST_TIMEOUT:-600}
t_list=$SECONDS
if ! python3 dv/tests/known_fail.py lint "$known"; then
  echo "regress-unit: the known-failure list $known does not parse"
  echo "0 passed, 1 failed"
  exit 1
fi
mapfile -t rows < <(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' "$list")
if [ ${#rows[@]} -eq 0 ]; then
  echo "regress-unit: the list $list is empty"
  echo "0 passed, 1 failed"
  exit 1
fi
names=$(printf '%s\n' "${rows[@]}" | awk '{print $1}' | sort -u)
bins=()
for n in $names; do bins+=("$broot/unit/$n/Vtb"); done
mkdir -p "$broot/unit"
make -s -k -j"$jobs" --no-print-directory BUILD_ROOT="$broot" "${bins[@]}" \
  > "$broot/unit/build.log" 2>&1 || echo "regress-unit: a build failed (log $broot/unit/build.log)"

run_unit() {
  local n=$1 s=$2 log=$bin_root/unit/$1/run_$2.log t0=$SECONDS rc=127
  rm -f "$bin_root/unit/$n/coverage_$s.dat"
  if [ -x "$bin_root/unit/$n/Vtb" ]; then
    # CPU time of the run (GNU time, when installed) into cpu_times.txt of the build folder.
    local tm=()
    [ -x /usr/bin/time ] && tm=(/usr/bin/time -a -o "$bin_root/cpu_times.txt"
      -f "cpu: unit test $n $s %U user %S sys %e wall")
    "${tm[@]}" timeout "$tmo" "$bin_root/unit/$n/Vtb" +SEED="$s" +verilator+seed+"$s" \
      +verilator+rand+reset+2 +verilator+coverage+file+"$bin_root/unit/$n/coverage_$s.dat" \
      > "$log" 2>&1
    rc=$?
  fi
  echo "$rc $n $s $((SECONDS - t0))"
}
export -f run_unit
bin_root=$(cd "$broot" && pwd)
export bin_root tmo
results=$(printf '%s\n' "${rows[@]}" | xargs -P "$jobs" -L 1 bash -c 'run_unit "$@"' _)

pass=0; fail=0; xfail=0
: > "$broot/unit/results.txt"
while read -r rc n s secs; do
  log=$broot/unit/$n/run_$s.log
  if [ "$rc" -eq 127 ]; then
    verdict="FAIL build failed"
  else
    verdict=$(python3 dv/tests/known_fail.py check "$known" "$n" "$log" "$rc" \
      "^$n: (PASS [1-9]|[1-9][0-9]* passed, 0 failed)")
  fi
  kind=${verdict%% *}; why=${verdict#"$kind"}; why=${why# }
  echo "$n $s $kind" >> "$broot/unit/results.txt"
  case "$kind" in
    PASS) echo "PASS  unit $n seed=$s ${secs}s"; pass=$((pass + 1)) ;;
    XPASS) echo "XPASS unit $n seed=$s ${secs}s ($why)"; pass=$((pass + 1)) ;;
    XFAIL) echo "XFAIL unit $n seed=$s (known issue: $why)"; xfail=$((xfail + 1)) ;;
    *) echo "FAIL  unit $n seed=$s (exit $rc: $why; log $log)"; fail=$((fail + 1)) ;;
  esac
done <<< "$results"
echo "regress-unit: $xfail known failures (dv/unit/known_fail.txt)"
echo "regress-unit: $((SECONDS - t_list)) s on $jobs jobs"
echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
