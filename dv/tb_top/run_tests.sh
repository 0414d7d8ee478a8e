#!/bin/bash
# Runs the top-level tests, one process each, and prints 'N passed, M failed'.
# Usage: run_tests.sh BINARY LOGDIR [JOBS] [plusargs...]
# TESTS (space separated) selects tests instead of tests.txt, SEED the seed.
binary=$1
logdir=$2
jobs=${3:-8}
shift 3 2>/dev/null || shift $#
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$logdir"

if [ -n "${MGB_ONE_TEST:-}" ]; then
  name=$MGB_ONE_TEST
  "$binary" +test="$name" +verilator+rand+reset+2 +verilator+seed+"${SEED:-1}" "$@" \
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

passed=$(grep -c '^PASS' "$logdir/summary.txt")
total=$(grep -vc '^\s*$' "$list")
failed=$((total - passed))
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
