#!/usr/bin/env bash
# Apply each mutant of mutants.tsv to a copy of the tree and run its test.
# usage: run.sh [UNIT...]   (no argument: every row)
# MUTANT_BASELINE_ONLY=1 stops after the named tests have run on the
# unchanged design.
# The test column is BENCH:TEST, where TEST "all" runs the bench's whole run
# target. A mutant is killed when its bench builds and the test then fails.
# A build failure or a line that cannot be found counts as a failure of this
# run, so the table gets fixed. Every named test must pass on the unchanged
# design before any mutant runs.
set -uo pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table="$here/mutants.tsv"
work=${MUTANT_DIR:-/tmp/mgb_mutants}
# A top-level bench build takes about 3 GB at its peak, so the default
# number of parallel runs also leaves 4 GB of memory to each.
mem_jobs=$(awk '/^MemAvailable:/ { print int($2 / (4 * 1048576)) }' /proc/meminfo)
jobs=${MUTANT_JOBS:-$(( ($(nproc) + 1) / 2 ))}
if [ -z "${MUTANT_JOBS:-}" ] && [ "${mem_jobs:-0}" -lt "$jobs" ]; then
  jobs=$(( mem_jobs > 0 ? mem_jobs : 1 ))
fi
units=" $* "
mkdir -p "$work"
# Copies share the compiler cache of this tree, which the tests may have filled
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}

# Make arguments that pick one test, or none for the whole run target
selection() {
  [ "$1" = "all" ] || printf 'TESTS=%s PLUSARGS=+test=%s' "$1" "$1"
}

# A run passes when it reports a pass and at least one test, so an empty
# selection never counts
passed() {
  grep -Eq '^(PASS|[1-9][0-9]* passed, 0 failed)$' "$1"
}

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy="$work/m$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -

  # The drawn line, or the one line that still carries its text
  local current target
  current=$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//')
  target=$line
  if [ "$current" != "$old" ]; then
    target=$(awk -v old="$old" '{ t = $0; sub(/^[[:space:]]+/, "", t); if (t == old) print NR }' \
      "$copy/$file")
    if [ "$(printf '%s\n' "$target" | grep -c .)" -ne 1 ]; then
      echo "mutant $id: LINE GONE ($file:$line)"
      return 2
    fi
  fi
  local indent
  indent=$(sed -n "${target}p" "$copy/$file" | sed 's/[^[:space:]].*//')
  NEW="$indent$new" LINE="$target" perl -i -pe 'if ($. == $ENV{LINE}) { $_ = "$ENV{NEW}\n" }' \
    "$copy/$file"

  local bench=${test%%:*} name=${test#*:}
  if ! make -C "$copy" BUILD_DIR="$copy/build" "build-$bench" > "$copy/build.log" 2>&1; then
    echo "mutant $id: NOT BUILT ($bench)"
    return 2
  fi
  if timeout 900 make -C "$copy" BUILD_DIR="$copy/build" $(selection "$name") \
      "run-$bench" > "$copy/run.log" 2>&1 && passed "$copy/run.log"; then
    echo "mutant $id: SURVIVED ($test) $file:$target"
    return 1
  fi
  echo "mutant $id: killed ($test)"
  rm -rf "$copy"
  return 0
}
export -f run_one selection passed
export root work

# A row with a waiver is not run; its reason is printed instead
rows=$(mktemp)
waived=0
while IFS=$'\t' read -r id unit file line old new test class waiver; do
  if [ "$units" = "  " ] || [[ "$units" == *" $unit "* ]]; then
    if [ -n "${waiver:-}" ]; then
      echo "mutant $id: waived: $waiver" >&2
      waived=$((waived + 1))
    else
      printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$old" "$new" "$test"
    fi
  fi
done < <(tail -n +2 "$table") > "$rows"
if [ "$waived" -gt 2 ]; then
  echo "more than two mutants waived"
  exit 1
fi

# Top-level rows go first because their builds are the longest
ordered=$(mktemp)
awk -F'\t' '$6 ~ /^tb_top:/' "$rows" > "$ordered"
awk -F'\t' '$6 !~ /^tb_top:/' "$rows" >> "$ordered"
mv "$ordered" "$rows"

total=$(wc -l < "$rows")
if [ "$total" -eq 0 ]; then
  echo "no mutant rows selected"
  exit 1
fi
# Each named test must pass on the unchanged design first, or a broken test
# would count as a kill. The tests' own build is reused when it is newer than
# every source, and the top-level tests run together in one call.
baseline_dir="$work/baseline"
rm -rf "$baseline_dir"
mkdir -p "$baseline_dir"
baseline_failed=0
for bench in $(cut -f6 "$rows" | cut -d: -f1 | sort -u); do
  result="$root/build/tests/$bench/result"
  if [ ! -f "$result" ] ||
      [ -n "$(find "$root/rtl" "$root/dv" "$root/Makefile" -path "$root/dv/mutants" -prune -o \
        -path "$root/dv/coverage" -prune -o -name __pycache__ -prune -o -newer "$result" -print -quit)" ]; then
    if ! make -C "$root" "build-$bench" > "$baseline_dir/$bench.build.log" 2>&1; then
      echo "baseline $bench: NOT BUILT (see $baseline_dir/$bench.build.log)"
      baseline_failed=$((baseline_failed + 1))
      continue
    fi
  fi
  names=$(awk -F'\t' -v bench="$bench" '$6 ~ "^" bench ":" { sub(/^[^:]*:/, "", $6); print $6 }' "$rows" |
    sort -u)
  if [ "$bench" = "tb_top" ]; then
    log="$baseline_dir/tb_top.log"
    make -C "$root" TESTS="$(echo $names)" run-tb_top > "$log" 2>&1
    for name in $names; do
      if grep -q "^PASS $name\$" "$log"; then
        echo "baseline tb_top:$name: passed"
      else
        echo "baseline tb_top:$name: FAILED (see $log)"
        baseline_failed=$((baseline_failed + 1))
      fi
    done
    continue
  fi
  for name in $names; do
    log="$baseline_dir/$bench-$name.log"
    if make -C "$root" $(selection "$name") "run-$bench" > "$log" 2>&1 && passed "$log"; then
      echo "baseline $bench:$name: passed"
    else
      echo "baseline $bench:$name: FAILED (see $log)"
      baseline_failed=$((baseline_failed + 1))
    fi
  done
done
if [ "$baseline_failed" -ne 0 ]; then
  echo "$baseline_failed tests fail on the unchanged design, so no mutant is run"
  exit 1
fi
if [ -n "${MUTANT_BASELINE_ONLY:-}" ]; then
  echo "baseline passed; no mutant run because MUTANT_BASELINE_ONLY is set"
  exit 0
fi

results=$(mktemp)
tr '\n' '\0' < "$rows" | xargs -0 -P "$jobs" -I{} bash -c \
  'IFS=$'"'"'\t'"'"' read -r id file line old new test <<< "$1"; run_one "$id" "$file" "$line" "$old" "$new" "$test"' _ {} \
  | tee "$results"
killed=$(grep -c ': killed' "$results" || true)
failed=$((total - killed))
echo "$killed passed, $failed failed"
[ "$failed" -eq 0 ]
