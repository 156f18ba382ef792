#!/usr/bin/env bash
# Runs make checks and counts them. Usage:
#   run_checks.sh <build dir> <parallel runs> <known-failures file> -- <serial checks> \
#     -- <parallel checks> [-- <final checks>]
# Serial checks run first, in order (builds that the others share); then the parallel ones;
# then the final ones, in order (checks that read what the others wrote, such as coverage).
# A failing check listed in the known-failures file is reported as KNOWN-FAIL and not counted
# as failed. Prints one line per check, with its wall time, and ends with "N passed, N failed".
set -u
build=$1; par=$2; known=$3; shift 3
[ "$1" = "--" ] && shift
serial=(); while [ $# -gt 0 ] && [ "$1" != "--" ]; do serial+=("$1"); shift; done
[ $# -gt 0 ] && shift
parallel=(); while [ $# -gt 0 ] && [ "$1" != "--" ]; do parallel+=("$1"); shift; done
[ $# -gt 0 ] && shift
final=("$@")
logs="$build/checks"; mkdir -p "$logs"; rm -f "$logs"/*.result

run_one() {
  local t=$1 logs=$2 known=$3 status start=$SECONDS
  if make --no-print-directory "$t" > "$logs/$t.log" 2>&1; then status=PASS
  elif grep -qx "$t" "$known" 2>/dev/null; then status=KNOWN-FAIL
  else status=FAIL
  fi
  echo "$status" > "$logs/$t.result"
  echo "$status  $t  ($((SECONDS - start)) s)"
  [ "$status" = FAIL ] && tail -n 5 "$logs/$t.log" | sed 's/^/    /'
  return 0
}
export -f run_one

for t in "${serial[@]}"; do run_one "$t" "$logs" "$known"; done
printf '%s\n' "${parallel[@]}" | xargs -P "$par" -I{} bash -c 'run_one "$@"' _ {} "$logs" "$known"
for t in "${final[@]}"; do run_one "$t" "$logs" "$known"; done

pass=$(grep -lx PASS "$logs"/*.result 2>/dev/null | wc -l)
fail=$(grep -lx FAIL "$logs"/*.result 2>/dev/null | wc -l)
kfail=$(grep -lx KNOWN-FAIL "$logs"/*.result 2>/dev/null | wc -l)
total=$(( ${#serial[@]} + ${#parallel[@]} + ${#final[@]} ))
missing=$(( total - pass - fail - kfail ))
fail=$(( fail + missing ))
echo "known failures (listed in $known): $kfail; logs in $logs"
echo "$pass passed, $fail failed" | tee "$build/test-summary.txt"
[ "$fail" -eq 0 ]
