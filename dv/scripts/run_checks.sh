#!/usr/bin/env bash
# Runs make checks and counts them. Usage:
#   run_checks.sh <build dir> <parallel runs> <known-failures file> -- <build checks> \
#     -- <checks> [-- <final checks>]
# One pool of <parallel runs> slots runs the build checks and the checks; a free slot takes
# the first check in list order whose dependencies have ended, so the lists are given longest
# first. A check is written name or name@dep1,dep2: it starts only after its dependencies have
# ended. A build check (shared builds: the benches, the programs) is a hard dependency: when
# it fails, its dependents fail without running (they would all rebuild it at once); any other
# dependency only orders (a mutant starts after the check whose build its copy reuses through
# the compiler cache). The final checks run last, in order (they read what the others wrote,
# such as coverage). A failing check listed in the known-failures file is reported as
# KNOWN-FAIL and not counted as failed. Prints one line per check, with its wall time, and
# ends with "N passed, N failed"; every check's time also goes to <build dir>/checks/times.txt.
set -u
build=$1; par=$2; known=$3; shift 3
[ "$1" = "--" ] && shift
builds=(); while [ $# -gt 0 ] && [ "$1" != "--" ]; do builds+=("$1"); shift; done
[ $# -gt 0 ] && shift
checks=(); while [ $# -gt 0 ] && [ "$1" != "--" ]; do checks+=("$1"); shift; done
[ $# -gt 0 ] && shift
final=("$@")
logs="$build/checks"; mkdir -p "$logs"; rm -f "$logs"/*.result "$logs"/.ended.* "$logs/times.txt"
t0=$SECONDS

run_one() {
  local t=$1 status start=$SECONDS
  if make --no-print-directory "$t" > "$logs/$t.log" 2>&1; then status=PASS
  elif grep -qx "$t" "$known" 2>/dev/null; then status=KNOWN-FAIL
  else status=FAIL
  fi
  echo "$status" > "$logs/$t.result"
  echo "$(( SECONDS - start )) $t" >> "$logs/times.txt"
  echo "$status  $t  ($(( SECONDS - start )) s, at $(( SECONDS - t0 )) s)"
  [ "$status" = FAIL ] && tail -n 5 "$logs/$t.log" | sed 's/^/    /'
  return 0
}

# The queue: build checks first, then the checks, in the order given; a name given twice
# runs once.
names=(); deps=()
declare -A is_build=() done_=() started=() known_name=()
for t in "${builds[@]}" "${checks[@]}"; do
  n=${t%%@*}
  [ -z "${known_name[$n]:-}" ] || continue
  known_name[$n]=1; names+=("$n")
  if [[ $t == *@* ]]; then deps+=("${t#*@}"); else deps+=(""); fi
done
for t in "${builds[@]}"; do is_build[$t]=1; done

# 0: ready, 1: waiting, 2: a build it needs failed
dep_state() {
  local d list state=0
  IFS=, read -r -a list <<< "$1"
  for d in "${list[@]}"; do
    [ -n "${known_name[$d]:-}" ] || continue
    [ -n "${done_[$d]:-}" ] || { state=1; continue; }
    if [ -n "${is_build[$d]:-}" ] && [ "$(cat "$logs/$d.result")" != PASS ]; then return 2; fi
  done
  return $state
}

running=0; left=${#names[@]}
while [ "$left" -gt 0 ]; do
  progress=1
  while [ "$running" -lt "$par" ] && [ "$progress" -eq 1 ]; do
    progress=0
    for i in "${!names[@]}"; do
      t=${names[$i]}
      [ -z "${started[$t]:-}" ] || continue
      dep_state "${deps[$i]}"; s=$?
      if [ $s -eq 2 ]; then
        started[$t]=1; done_[$t]=1; left=$(( left - 1 ))
        echo FAIL > "$logs/$t.result"
        echo "FAIL  $t  (not run: a build it needs failed: ${deps[$i]})"
        progress=1; continue
      fi
      [ $s -eq 0 ] || continue
      started[$t]=1
      ( run_one "$t"; echo "$t" > "$logs/.ended.$BASHPID" ) &
      running=$(( running + 1 )); progress=1
      break
    done
  done
  [ "$running" -gt 0 ] || break
  wait -n
  for f in "$logs"/.ended.*; do
    [ -e "$f" ] || continue
    t=$(cat "$f"); rm -f "$f"
    done_[$t]=1; running=$(( running - 1 )); left=$(( left - 1 ))
  done
done
wait
for t in "${final[@]}"; do run_one "$t"; done

pass=$(grep -lx PASS "$logs"/*.result 2>/dev/null | wc -l)
fail=$(grep -lx FAIL "$logs"/*.result 2>/dev/null | wc -l)
kfail=$(grep -lx KNOWN-FAIL "$logs"/*.result 2>/dev/null | wc -l)
total=$(( ${#names[@]} + ${#final[@]} ))
missing=$(( total - pass - fail - kfail ))
fail=$(( fail + missing ))
echo "wall time $(( SECONDS - t0 )) s, $par checks at a time"
echo "known failures (listed in $known): $kfail; logs in $logs"
echo "$pass passed, $fail failed" | tee "$build/test-summary.txt"
[ "$fail" -eq 0 ]
