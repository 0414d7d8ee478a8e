#!/bin/bash
# Runs the top-level tests, one process each, and prints 'N passed, M failed'.
# Usage: run_tests.sh BINARY LOGDIR [JOBS] [plusargs...]
# TESTS (space separated) selects tests instead of tests.txt, SEED the seed,
# and COVERAGE_DIR, when set, receives each test's coverage data.
binary=$1
logdir=$2
jobs=${3:-8}
shift 3 2>/dev/null || shift $#
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$logdir"

if [ -n "${MGB_ONE_TEST:-}" ]; then
  name=$MGB_ONE_TEST
  coverage=()
  if [ -n "${COVERAGE_DIR:-}" ]; then
    mkdir -p "$COVERAGE_DIR"
    coverage=(+verilator+coverage+file+"$COVERAGE_DIR/$name.dat")
  fi
  "$binary" +test="$name" +verilator+rand+reset+2 +verilator+seed+"${SEED:-1}" "${coverage[@]}" "$@" \
    > "$logdir/$name.log" 2>&1
  status=$?
  if [ $status -eq 0 ] && grep -q "^PASS $name\$" "$logdir/$name.log"; then
    echo "PASS $name"
  else
    echo "FAIL $name (exit $status, log $logdir/$name.log)"
  fi
  exit 0
fi

list="$logdir/tests.lst"
if [ -n "${TESTS:-}" ]; then
  printf '%s\n' $TESTS > "$list"
else
  grep -v '^\s*$' "$here/tests.txt" > "$list"
fi

xargs -P "$jobs" -I{} env MGB_ONE_TEST={} "$0" "$binary" "$logdir" 1 "$@" < "$list" |
  tee "$logdir/summary.txt"

# A test listed in known_failures.txt still runs, and its failure is shown
# but not counted; the README's known issues give the reason.
known="$here/known_failures.txt"
passed=$(grep -c '^PASS' "$logdir/summary.txt")
known_failed=0
while read -r line; do
  name=${line#FAIL }
  name=${name%% *}
  if [ -f "$known" ] && grep -q "^$name\b" "$known"; then
    echo "KNOWN FAILURE $name"
    known_failed=$((known_failed + 1))
  fi
done < <(grep '^FAIL' "$logdir/summary.txt")
total=$(grep -vc '^\s*$' "$list")
failed=$((total - passed - known_failed))
[ "$known_failed" -eq 0 ] || echo "$known_failed known failures"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
