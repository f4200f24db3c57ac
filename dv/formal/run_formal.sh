#!/usr/bin/env bash
# Runs every SymbiYosys proof under dv/formal (one folder per harness, one .sby file in each),
# ELB_JOBS at a time, each in its own work folder under the given build folder, and prints one
# line per proof: name, result, wall time. A proof passes only when sby ends with PASS and its
# log shows a proof by k-induction (mode prove); a failed or undecided proof (UNKNOWN), a tool
# error, a missing tool or harness and a time-out (ELB_FORMAL_TIMEOUT seconds) fail the run.
set -u
broot=$1
jobs=${ELB_JOBS:-$(nproc 2>/dev/null || echo 2)}
tmo=${ELB_FORMAL_TIMEOUT:-600}
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$broot"
broot=$(cd "$broot" && pwd)

for tool in sby yosys yosys-smtbmc yices-smt2; do
  if ! command -v "$tool" > /dev/null 2>&1; then
    echo "formal: required tool $tool is not installed"
    exit 1
  fi
done

mapfile -t sbys < <(find "$here" -mindepth 2 -maxdepth 2 -name '*.sby' | sort)
if [ ${#sbys[@]} -eq 0 ]; then
  echo "formal: no harness found under $here"
  exit 1
fi

prove_one() {
  local sby=$1 name t0=$SECONDS rc res
  name=$(basename "$(dirname "$sby")")
  if ! grep -Eq '^mode[[:space:]]+prove' "$sby"; then
    echo "$name FAIL(not-mode-prove) 0"
    return
  fi
  (cd "$(dirname "$sby")" && timeout "$tmo" sby -f "$(basename "$sby")" -d "$broot/$name") \
    > "$broot/$name.log" 2>&1
  rc=$?
  res=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$broot/$name.log" | tail -1)
  [ -n "$res" ] || res=ERROR
  [ "$rc" -eq 124 ] && res=TIMEOUT
  if [ "$res" = PASS ] && ! grep -q 'successful proof by k-induction' "$broot/$name.log"; then
    res=NOT-PROVED
  fi
  echo "$name $res $((SECONDS - t0))"
}
export -f prove_one
export broot tmo

t0=$SECONDS
results=$(printf '%s\n' "${sbys[@]}" | xargs -P "$jobs" -I{} bash -c 'prove_one "$@"' _ {})
pass=0
fail=0
printf '%-12s %-10s %s\n' proof result time
while read -r name res secs; do
  printf '%-12s %-10s %ss\n' "$name" "$res" "$secs"
  if [ "$res" = PASS ]; then
    pass=$((pass + 1))
  else
    fail=$((fail + 1))
    echo "      log: $broot/$name.log"
  fi
done <<< "$(sort <<< "$results")"
echo "formal: $pass proved, $fail not proved, $((SECONDS - t0)) s on $jobs jobs"
[ $fail -eq 0 ]
