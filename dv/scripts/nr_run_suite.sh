#!/usr/bin/env bash
# =============================================================================
# nr_run_suite.sh
# Runs unit and top-level tests and tallies results
# =============================================================================
set -u

build=${1:-build}
only=${2:-}
only_seed=${3:-1}
suite=${NR_SUITE:-dv/tests/cases/suite.txt}
known=dv/tests/cases/known_issues.txt
limit=${NR_TEST_TIMEOUT:-900}
cpu_limit=${NR_TEST_CPU_LIMIT:-600}
jobs=${NR_TEST_JOBS:-$(nproc)}
units=${NR_UNITS:-1}
results=$build/results

# A known-issue line names a test and seed (name:seed), or a test alone for
# every seed
is_known() {
  [ -f "$known" ] && grep -qE "^($1|${1%%:*})([[:space:]]|$)" "$known"
}

# One run: log, command... Each run has a wall-clock and a CPU limit, and
# its wall and CPU seconds go to the log.
run_one() {
  local log=$1
  shift
  mkdir -p "$(dirname "$log")"
  local status=0 wall cpu TIMEFORMAT='%R %U'
  { time { (ulimit -St "$cpu_limit" && exec timeout "$limit" "$@") >"$log" 2>&1; }; } \
    2>"$log.time" || status=$?
  read -r wall cpu < <(tail -1 "$log.time")
  rm -f "$log.time"
  [ -z "$(tail -c 1 "$log")" ] || echo >>"$log"
  echo "TIME: ${wall%.*} s wall, ${cpu%.*} s CPU" >>"$log"
  if [ $status -eq 0 ] && grep -q '^RESULT: PASS' "$log" && ! grep -q '^RESULT: FAIL' "$log"; then
    return 0
  fi
  [ $status -eq 124 ] && echo "RESULT: FAIL wall-clock limit of ${limit}s" >>"$log"
  [ $status -eq 152 ] && echo "RESULT: FAIL CPU limit of ${cpu_limit}s" >>"$log"
  return 1
}

# Each run leaves one line in its own result file, with its times
tally() {
  local name=$1 ok=$2 log=$3 line times
  times=$(sed -n 's/^TIME: \(.*\) s wall, \(.*\) s CPU$/\1 s, \2 s CPU/p' "$log" 2>/dev/null | tail -1)
  times=$(printf '%-22s' "${times:-no time}")
  if [ "$ok" -eq 0 ]; then
    line="PASS  $times $name"
  elif is_known "$name"; then
    line="KNOWN $times $name ($(grep -m1 '^RESULT:' "$log" || echo 'no result line'))"
  else
    line="FAIL  $times $name ($(grep -m1 '^RESULT:' "$log" || echo 'no result line'), log $log)"
  fi
  echo "$line" >"$results/${name/:/.}"
  echo "$line"
}

unit_test() {
  local unit=$1 seed=$2
  local bin=$build/unit/$unit/Vtb log=$build/logs/$unit.$seed.log
  if [ ! -x "$bin" ]; then
    echo "RESULT: FAIL missing binary $bin" >"$log"
    tally "$unit:$seed" 1 "$log"
    return
  fi
  run_one "$log" "$bin" "+seed=$seed" +verilator+rand+reset+2 "+verilator+seed+$seed"
  tally "$unit:$seed" $? "$log"
}

# Arguments starting with -- go to the packet check, limit=seconds replaces
# the wall-clock limit of this run, the rest go to the simulator, followed
# by NR_SIM_ARGS. A name such as send_basic@asap7 runs send_basic on the
# top_asap7 build.
top_test() {
  local name=$1 seed=$2
  local test=${name%@*} variant=
  [ "$test" = "$name" ] || variant=_${name#*@}
  shift 2
  local check_args=() sim_args=() limit=$limit
  for arg in "$@"; do
    case "$arg" in
      --*) check_args+=("$arg") ;;
      limit=*) limit=${arg#limit=} ;;
      *) sim_args+=("$arg") ;;
    esac
  done
  # shellcheck disable=SC2206
  sim_args+=(${NR_SIM_ARGS:-})
  local bin=$build/top$variant/Vnr_tb_top log=$build/logs/$name.$seed.log
  local pcap=$build/pcap/$name.$seed.pcap
  rm -f "$pcap"
  if [ ! -x "$bin" ]; then
    echo "RESULT: FAIL missing binary $bin" >"$log"
    tally "$name:$seed" 1 "$log"
    return
  fi
  if ! run_one "$log" "$bin" "+test=$test" "+seed=$seed" "+pcap=$pcap" +verilator+rand+reset+2 \
    "+verilator+seed+$seed" "${sim_args[@]}"; then
    tally "$name:$seed" 1 "$log"
    return
  fi
  if ! python3 dv/scripts/nr_pcap_check.py "${check_args[@]}" "$pcap" >>"$log" 2>&1; then
    echo "RESULT: FAIL packet check of $pcap" >>"$log"
    sed -i '0,/^RESULT: PASS/s//RESULT: PASS before packet check/' "$log"
    tally "$name:$seed" 1 "$log"
    return
  fi
  tally "$name:$seed" 0 "$log"
}

# Runs are started in the background, at most $jobs at once
launch() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  "$@" &
}

rm -rf "$results"
mkdir -p "$results" "$build/logs" "$build/pcap"

if [ -n "$only" ]; then
  if [ -f "dv/unit/$only/tb.f" ]; then
    unit_test "$only" "$only_seed"
  else
    # The line of the same name and seed, else the first line of the name
    args=$(awk -v t="$only" -v s="$only_seed" '
      $1 == t && !any { any = 1; for (i = 3; i <= NF; i++) first = first $i " " }
      $1 == t && $2 == s { for (i = 3; i <= NF; i++) printf "%s ", $i; found = 1; exit }
      END { if (!found) printf "%s", first }' "$suite")
    # shellcheck disable=SC2086
    top_test "$only" "$only_seed" $args
  fi
else
  for tb in dv/unit/*/tb.f; do
    [ "$units" = 1 ] || break
    unit=$(basename "$(dirname "$tb")")
    for seed in 1 2 3; do
      launch unit_test "$unit" "$seed"
    done
  done
  if [ ! -f "$suite" ]; then
    echo "FAIL  suite list $suite missing" >"$results/suite-list"
  else
    while read -r name seed args; do
      case "$name" in '' | \#*) continue ;; esac
      # shellcheck disable=SC2086
      launch top_test "$name" "$seed" $args
    done <"$suite"
  fi
  wait
fi

passed=$(cat "$results"/* 2>/dev/null | grep -c '^PASS')
failed=$(cat "$results"/* 2>/dev/null | grep -c '^FAIL')
known_failed=$(cat "$results"/* 2>/dev/null | grep -c '^KNOWN')
if [ $((passed + failed + known_failed)) -eq 0 ]; then
  echo "no test ran"
  failed=1
fi
[ "$known_failed" -gt 0 ] && echo "$known_failed known-issue tests failed (listed in $known)"
[ "$failed" -gt 0 ] && grep -h '^FAIL' "$results"/*
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
