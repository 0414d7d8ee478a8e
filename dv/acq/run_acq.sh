#!/bin/bash
# Long acquisition runs of the top-level testbench, outside CI.
# Usage: run_acq.sh BINARY LOGDIR [JOBS] [SEED]
binary=$1
logdir=$2
jobs=${3:-3}
seed=${4:-1}
here=$(cd "$(dirname "$0")" && pwd)
trials=100
chunks=5
mkdir -p "$logdir"

# one line per run: name, then plusargs
runs="$logdir/runs.lst"
{
  per=$(((trials + chunks - 1) / chunks))
  for ((c = 0; c < chunks; c++)); do
    first=$((c * per))
    count=$((trials - first < per ? trials - first : per))
    echo "acq_detect_$c +test=acq_detect +acq_first=$first +acq_trials=$count +acq_needed=0 +acq_seed=$seed"
  done
  echo "acq_cycles_32 +test=acq_cycles +acq_codes=32"
  echo "acq_throughput_32 +test=acq_throughput +acq_codes=32"
  echo "acq_index_wide +test=acq_index_wide"
  echo "acq_noise_lags_long +test=acq_noise_lags +acq_snapshots=8 +acq_noise_bins=41"
  for ((s = 1; s <= 5; s++)); do
    echo "acq_handover_$s +test=acq_handover +acq_seed=$s"
  done
} > "$runs"

run_one() {
  local name=$1
  shift
  local test
  test=$(sed -n 's/^+test=//p' <<< "$(printf '%s\n' "$@")")
  # runs of one test get their own folder and seed, because the model
  # files are named by test and seed
  local run_seed=$((seed * 1000 + $(printf '%s' "$name" | cksum | cut -d ' ' -f 1) % 1000))
  mkdir -p "$logdir/$name"
  "$binary" "$@" +verilator+rand+reset+2 +verilator+seed+"$run_seed" +acq_script="$here/acq_expect.py" \
    +acq_dir="$logdir/$name" > "$logdir/$name.log" 2>&1
  if [ $? -eq 0 ] && grep -q "^PASS $test\$" "$logdir/$name.log"; then
    echo "PASS $name"
  else
    echo "FAIL $name (log $logdir/$name.log)"
  fi
}
export -f run_one
export binary logdir seed here

xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ < "$runs" | tee "$logdir/summary.txt"

# detection over every chunk against the specification's 95 of 100
hits=0
done_trials=0
for ((c = 0; c < chunks; c++)); do
  line=$(grep -h "detection at 40 dB-Hz" "$logdir/acq_detect_$c.log" 2> /dev/null | tail -n 1)
  if [[ $line =~ ([0-9]+)\ of\ ([0-9]+)\ trials ]]; then
    hits=$((hits + BASH_REMATCH[1]))
    done_trials=$((done_trials + BASH_REMATCH[2]))
  fi
done
grep -h "miss in trial" "$logdir"/acq_detect_*.log | sed 's/^.*miss in /  /'
echo "detection at 40 dB-Hz: $hits of $done_trials trials (at least 95 of $trials needed)"
grep -h "core cycles from the last snapshot sample" "$logdir/acq_cycles_32.log" | sed 's/^.*\] //'
grep -h "no block lost" "$logdir/acq_throughput_32.log" | sed 's/^.*\] //'
grep -h "first peaks over" "$logdir/acq_noise_lags_long.log" | sed 's/^.*\] //'
for ((s = 1; s <= 5; s++)); do
  grep -h "absent PRN" "$logdir/acq_handover_$s.log" | sed 's/^.*\] //; s/, count.*$//'
done

failed=$(grep -c '^FAIL' "$logdir/summary.txt")
if [ "$done_trials" -ne "$trials" ] || [ "$hits" -lt 95 ]; then
  failed=$((failed + 1))
fi
if [ "$failed" -eq 0 ]; then
  echo "PASS"
else
  echo "FAIL ($failed)"
fi
[ "$failed" -eq 0 ]
