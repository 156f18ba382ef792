#!/usr/bin/env bash
# Runs one planted RTL fault (a mutant) of dv/mutants/mutants.tsv against its catching test.
# Usage: mutant.sh <id>
# The fault is applied to a copy of the repository in build/mutants/<id> (never to the
# product): line <line> of <file> must read <old> exactly (leading blanks aside), and is
# replaced by <new> with the same indentation. The test runs in the copy with its own build
# folder. Exit status: 0 when the test fails on the mutant (the mutant is killed), 1 when the
# test passes (the mutant survives), 2 when the mutant cannot be run: the row is missing or
# malformed, the line does not match, the copy does not build (a build error is no kill), or
# the run reaches the wall-clock limit (no kill either; the bench's own cycle watchdog is).
set -u
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
id=${1:?usage: mutant.sh <id>}
limit=${MUTANT_TIMEOUT:-1200}

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || { echo "MUTANT $id: no such row in $table"; exit 2; }
IFS=$'\t' read -r _ unit kind file line old new test <<< "$row"
[ -n "${test:-}" ] || { echo "MUTANT $id: malformed row"; exit 2; }

work=build/mutants/$id
rm -rf "$work"; mkdir -p "$work"
git ls-files -z | grep -z -v '^dv/mutants/' | xargs -0 cp --parents -t "$work"
mkdir -p "$work/build"
[ -d build/venv ] && ln -s "$PWD/build/venv" "$work/build/venv"

actual=$(sed -n "${line}p" "$work/$file")
if [ "$(echo "$actual" | sed 's/^[[:space:]]*//')" != "$old" ]; then
  echo "MUTANT $id: $file:$line reads '$actual', not '$old'"; exit 2
fi
indent=$(echo "$actual" | sed 's/[^[:space:]].*//')
NEW="$indent$new" LINE="$line" perl -i -pe 'if ($. == $ENV{LINE}) { $_ = "$ENV{NEW}\n" }' \
  "$work/$file"
cmp -s "$file" "$work/$file" && { echo "MUTANT $id: the change leaves the file as it was"; exit 2; }

# Top-level checks take the suite's programs from the build folder, as make test builds them.
case "$test" in
  prog.*|progalt.*|random*|debug.*|reset.*|topdown*)
    make -C "$work" --no-print-directory programs > "$work/programs.log" 2>&1 ||
      { echo "MUTANT $id: the programs do not build: not a kill"; exit 2; };;
esac

start=$SECONDS
timeout "$limit" make -C "$work" --no-print-directory "$test" JOBS=2 > "$work/test.log" 2>&1
rc=$?
secs=$((SECONDS - start))
if [ $rc -eq 124 ]; then
  echo "MUTANT $id ($unit, $kind): $test reached the ${limit} s wall-clock limit: not a kill"
  exit 2
fi
# A build error is Verilator's (file:line:column, "Exiting due to") or the C++ compiler's; a
# run that reached simulation (an assertion, a $stop, a verdict line) built.
build_err='^%Error: [^ ]+:[0-9]+:[0-9]+:|Exiting due to .*error|: error: '
ran='^RESULT |^(PASS|FAIL) |Assertion failed|Verilog \$stop'
if grep -q -E 'build failed|bench build' "$work/test.log" ||
   { grep -q -E "$build_err" "$work/test.log" && ! grep -q -E "$ran" "$work/test.log"; }; then
  echo "MUTANT $id ($unit, $kind): the mutated copy does not build: not a kill"
  exit 2
fi
if [ $rc -ne 0 ]; then
  echo "MUTANT $id ($unit, $kind): killed by $test (${secs} s)"
  exit 0
fi
echo "MUTANT $id ($unit, $kind): SURVIVED $test (${secs} s): $file:$line '$old' -> '$new'"
exit 1
