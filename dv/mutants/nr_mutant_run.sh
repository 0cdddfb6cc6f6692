#!/usr/bin/env bash
# =============================================================================
# nr_mutant_run.sh
# Applies each table mutant to a copy and runs its test
# =============================================================================
# Usage: dv/mutants/nr_mutant_run.sh <out-dir> [id ...]   (from the repository root)
# NR_MUTANT_JOBS rows run at once (default: the number of cores).
# NR_MUTANT_REUSE names a build directory of this working tree whose
# up-to-date testbenches serve as the baseline, and NR_MUTANT_LOGS the log
# folder of a whole suite run on it.
set -u

out=${1:?usage: nr_mutant_run.sh <out-dir> [id ...]}
shift
only=" $* "
table=dv/mutants/mutants.tsv
jobs=${NR_MUTANT_JOBS:-$(nproc)}
mkdir -p "$out"
out=$(cd "$out" && pwd)
results=$out/results.tsv

[ -f "$table" ] || { echo "FAIL  mutant table $table missing"; exit 1; }
command -v ccache >/dev/null || { echo "FAIL  ccache missing"; exit 1; }

# A mutant changes one unit, so with a compiler cache shared by every copy
# only the objects that hold that unit are compiled again
cache_given=${CCACHE_DIR:+1}
export OBJCACHE=ccache
export CCACHE_DIR=${CCACHE_DIR:-$out/ccache}
export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$out}
export CCACHE_NOHASHDIR=1
export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_MAXSIZE=${CCACHE_MAXSIZE:-20G}

# -----------------------------------------------------------------------------
# Snapshot of the repository
# -----------------------------------------------------------------------------

# Every mutant starts from this copy, so the working tree is never touched
rm -rf "$out/src"
mkdir -p "$out/src"
if git rev-parse --is-inside-work-tree >/dev/null 2>&1; then
  git ls-files -z -co --exclude-standard | tar --null -T - -cf - | tar -xf - -C "$out/src"
else
  tar --exclude=./build -cf - . | tar -xf - -C "$out/src"
fi

# Make target of a test
target_of() {
  if [ -f "$out/src/dv/unit/$1/tb.f" ]; then
    echo "$2/unit/$1/Vtb"
  else
    echo "$2/top/Vnr_tb_top"
  fi
}

# CPU seconds of a command go to a file, and its output and status pass
# through: file, command...
timed() {
  local file=$1 TIMEFORMAT='%U %S'
  shift
  { time "$@" 2>&4; } 4>&2 2>"$file"
}

# Whole CPU seconds in a file written by timed
cpu_of() {
  awk '{ printf "%d", $1 + $2 }' "$1" 2>/dev/null || echo 0
}

# Build one test in a tree: tree, build dir, test, jobs
build_test() {
  make -C "$1" BUILD="$2" JOBS="$4" UNIT_JOBS="$4" "$(target_of "$3" "$2")" >"$2.make.log" 2>&1
}

# Run one test and classify its log: tree, build dir, test, seed, wall-clock
# limit, simulator arguments
run_test() {
  local tree=$1 build=$2 test=$3 seed=$4 limit=$5 sim_args=${6:-}
  local log=$build/logs/$test.$seed.log
  (cd "$tree" && NR_TEST_JOBS=1 NR_TEST_TIMEOUT=$limit NR_TEST_CPU_LIMIT=$limit NR_SIM_ARGS=$sim_args \
    dv/scripts/nr_run_suite.sh "$build" "$test" "$seed") >"$build.run.log" 2>&1
  # The log decides, because the suite runner passes a failing test that is
  # on the known-issue list
  if [ ! -f "$log" ]; then
    echo "no-result	no log written"
  elif grep -qE '^RESULT: FAIL (wall-clock|CPU) limit' "$log"; then
    echo "time-out	$(grep -m1 -E '^RESULT: FAIL (wall-clock|CPU) limit' "$log" | cut -c15-)"
  elif grep -q '^RESULT: FAIL' "$log"; then
    echo "fail	$(grep -m1 -E '^RESULT: FAIL|Assertion failed|^%Error' "$log" | cut -c1-160)"
  elif grep -q '^RESULT: PASS' "$log"; then
    echo "pass	$(grep -m1 '^RESULT:' "$log")"
  elif grep -qE 'Assertion failed|^%Error: .*\.sv:[0-9]+' "$log"; then
    echo "fail	$(grep -m1 -E 'Assertion failed|^%Error' "$log" | cut -c1-160)"
  else
    echo "no-result	$(tail -n 1 "$log" | cut -c1-160)"
  fi
}

# Starts a command in the background, at most $jobs at once
launch() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  "$@" &
}

# -----------------------------------------------------------------------------
# Rows
# -----------------------------------------------------------------------------

ids=()
declare -A unit file line old new test status
while IFS=$'\t' read -r id u f n o w _kind _operator t s; do
  case "$id" in '' | \#* | id) continue ;; esac
  [ "$only" = "  " ] || [[ "$only" == *" $id "* ]] || continue
  unit[$id]=$u file[$id]=$f line[$id]=$n old[$id]=$o new[$id]=$w test[$id]=$t status[$id]=$s
  ids+=("$id")
done <"$table"

# -----------------------------------------------------------------------------
# Baseline
# -----------------------------------------------------------------------------

# Each named test runs once on the unmodified copy. A mutant is judged only
# against a test that passes there. A top-level run gets a cycle watchdog of
# four times the test's own cycles, so that a hang ends as a kill by the
# testbench. The wall-clock limit of ten times the test's own run time plus
# five minutes only stops a run that the watchdog cannot, and is no kill.
keys=$(for id in "${ids[@]}"; do echo "${test[$id]}"; done | sort -u)
targets=$(for key in $keys; do target_of "${key%%:*}" "$out/base"; done | sort -u)
mkdir -p "$out/base"
find "$out/base" -maxdepth 2 -type l -delete

# Reuse of the main build
# A testbench that make finds up to date in the working tree was built from
# the same sources as the snapshot, so the baseline runs it in place. This
# holds only with the caller's own compiler cache, because the mutant builds
# find the unchanged objects there and not in a fresh cache.
reuse=${NR_MUTANT_REUSE:-}
if [ -n "$reuse" ] && [ -n "$cache_given" ] && [ -d "$reuse" ]; then
  reuse=$(cd "$reuse" && pwd)
  built=""
  for target in $targets; do
    part=$(dirname "${target#"$out/base/"}")
    if make -q BUILD="$reuse" "$reuse/$part/$(basename "$target")" >/dev/null 2>&1; then
      mkdir -p "$(dirname "$out/base/$part")"
      rm -rf "${out:?}/base/$part"
      ln -s "$reuse/$part" "$out/base/$part"
      echo "BASE reuses $reuse/$part"
    else
      built+=" $target"
    fi
  done
  targets=$built
fi

# shellcheck disable=SC2086
if [ -n "$targets" ] && ! make -C "$out/src" BUILD="$out/base" -j "$jobs" JOBS="$jobs" UNIT_JOBS=1 $targets \
  >"$out/base.make.log" 2>&1; then
  echo "BASE build error (log $out/base.make.log), rows are judged against the targets that built"
fi

# Suite logs
# NR_MUTANT_LOGS names the log folder of a whole suite run on the reused
# build, made with the suite list of this tree and no extra simulator
# arguments. A test that passed there on its one suite line, with a log
# newer than its testbench, is not run again, and its log gives the run
# time and cycles. Any other outcome is run again here.
suite_logs=${NR_MUTANT_LOGS:+$(cd "$NR_MUTANT_LOGS" 2>/dev/null && pwd)}
suite_log() {
  local name=$1 seed=$2 build=$3 part=top binary=Vnr_tb_top log
  [ -n "$suite_logs" ] || return 1
  if [ -f "$out/src/dv/unit/$name/tb.f" ]; then
    part=unit/$name binary=Vtb
  elif ! awk -v t="$name" -v s="$seed" '$1 == t && $2 == s { lines++ } END { exit lines != 1 }' \
    "$out/src/dv/tests/cases/suite.txt"; then
    return 1
  fi
  log=$suite_logs/$name.$seed.log
  [ -L "$out/base/$part" ] && [ -f "$log" ] && [ "$log" -nt "$out/base/$part/$binary" ] || return 1
  grep -q '^RESULT: PASS' "$log" && ! grep -q '^RESULT: FAIL' "$log" || return 1
  grep -q '^TIME: [0-9]* s wall' "$log" || return 1
  [ "$part" != top ] || grep -q '\$finish at [0-9.]*[munp]*s;' "$log" || return 1
  mkdir -p "$build/logs"
  cp "$log" "$build/logs/"
}

baseline() {
  local key=$1 name=${1%%:*} seed=${1##*:} start took result note
  local build=$out/base-runs/${key/:/.}
  mkdir -p "$build"
  ln -sfn "$out/base/top" "$build/top"
  ln -sfn "$out/base/unit" "$build/unit"
  if suite_log "$name" "$seed" "$build"; then
    result="pass	$(grep -m1 '^RESULT:' "$build/logs/$name.$seed.log") from the suite log"
    took=$(sed -n 's/^TIME: \([0-9]*\) s wall.*/\1/p' "$build/logs/$name.$seed.log" | tail -1)
  else
    start=$(date +%s)
    result=$(timed "$build.cpu" run_test "$out/src" "$build" "$name" "$seed" "${NR_MUTANT_BASE_LIMIT:-900}")
    took=$(($(date +%s) - start))
  fi
  # Simulated time of the end of a top-level run, in its cycles of 2,500 ps.
  # The unit testbenches run other clocks and have watchdogs of their own.
  cycles=""
  watchdog="-"
  if [ ! -f "$out/src/dv/unit/$name/tb.f" ]; then
    cycles=$(sed -n 's/.*\$finish at \([0-9.]*\)\([munp]*s\);.*/\1 \2/p' \
      "$build/logs/$name.$seed.log" | awk '
        { scale = ($2 == "s") ? 1e12 : ($2 == "ms") ? 1e9 : ($2 == "us") ? 1e6 : ($2 == "ns") ? 1e3 : 1
          printf "%d", $1 * scale / 2500 }' | head -1)
    [ -z "$cycles" ] || watchdog="+watchdog=$((4 * cycles + 20000))"
  fi
  note="${took}s${cycles:+, $cycles cycles}"
  [ ! -f "$build.cpu" ] || note+=", $(cpu_of "$build.cpu") s CPU"
  printf '%s\t%s\t%s\t%s\n' "${result%%$'\t'*}" "$((10 * took + 300))" "$watchdog" \
    "${result#*$'\t'} ($note)" >"$build.base"
}

for key in $keys; do
  launch baseline "$key"
done
wait

declare -A base_result base_limit base_args
for key in $keys; do
  IFS=$'\t' read -r base_result[$key] base_limit[$key] base_args[$key] detail \
    <"$out/base-runs/${key/:/.}.base"
  [ "${base_args[$key]}" != "-" ] || base_args[$key]=""
  echo "BASE $key ${base_result[$key]} $detail"
done

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------

# One row, with its build jobs: its result line goes to $out/<id>.result
judge() {
  local id=$1 share=$2 key=${test[$1]} name=${test[$1]%%:*} seed=${test[$1]##*:}
  local path=$out/src/${file[$id]} result="" detail="" at=${line[$id]} matches tree verdict

  # Line check: the old text must be on its line, or once in the file
  if [ ! -f "$path" ]; then
    result="line-gone" detail="file gone"
  elif [ "$(sed -n "${at}p" "$path")" != "${old[$id]}" ]; then
    matches=$(grep -nxF -- "${old[$id]}" "$path" | cut -d: -f1)
    if [ "$(echo "$matches" | grep -c .)" -eq 1 ]; then
      detail="line moved to $matches"
      at=$matches
    else
      result="line-gone" detail="old text not found once in the file"
    fi
  fi

  if [ -z "$result" ] && [ "${base_result[$key]}" != "pass" ]; then
    result="not-judged" detail="test does not pass unmodified (${base_result[$key]})"
  fi

  if [ -z "$result" ]; then
    tree=$out/$id/src
    rm -rf "$out/$id"
    mkdir -p "$out/$id"
    cp -r "$out/src" "$tree"
    NR_LINE=$at NR_NEW=${new[$id]} awk '
      NR == ENVIRON["NR_LINE"] { print ENVIRON["NR_NEW"]; next }
      { print }' "$path" >"$tree/${file[$id]}"
    if ! timed "$out/$id/build.cpu" build_test "$tree" "$out/$id/build" "$name" "$share"; then
      result="build-error" detail="log $out/$id/build.make.log"
    else
      verdict=$(timed "$out/$id/run.cpu" run_test "$tree" "$out/$id/build" "$name" "$seed" \
        "${base_limit[$key]}" "${base_args[$key]}")
      result=${verdict%%$'\t'*}
      detail="${detail:+$detail, }${verdict#*$'\t'}"
      detail+=" (build $(cpu_of "$out/$id/build.cpu") s, run $(cpu_of "$out/$id/run.cpu") s CPU)"
      case "$result" in
        fail) result="killed" ;;
        pass) result="survived" ;;
      esac
    fi
    # Keep the logs only, because a top-level build takes about 500 MB
    rm -rf "$tree" "$out/$id/build/unit" "$out/$id/build/top"
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "${unit[$id]}" "$key" "${status[$id]}" "$result" "$detail" \
    >"$out/$id.result"
}

# Top-level rows start first, because their builds take longest. A build
# gets its share of the cores that the running rows leave free, so that a
# row started while few others run does not compile at one job.
order=()
for id in "${ids[@]}"; do
  [ -f "$out/src/dv/unit/${test[$id]%%:*}/tb.f" ] || order+=("$id")
done
for id in "${ids[@]}"; do
  [ ! -f "$out/src/dv/unit/${test[$id]%%:*}/tb.f" ] || order+=("$id")
done

declare -A held
left=${#order[@]}
for id in "${order[@]}"; do
  rm -f "$out/$id.result"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done

  # Jobs of this row
  free=$jobs
  for pid in "${!held[@]}"; do
    if kill -0 "$pid" 2>/dev/null; then
      free=$((free - held[$pid]))
    else
      unset "held[$pid]"
    fi
  done
  starting=$((jobs - $(jobs -rp | wc -l)))
  [ "$starting" -le "$left" ] || starting=$left
  share=$(((free + starting - 1) / starting))
  [ "$share" -ge 1 ] || share=1

  judge "$id" "$share" &
  held[$!]=$share
  left=$((left - 1))
done
wait

# -----------------------------------------------------------------------------
# Counts
# -----------------------------------------------------------------------------

# A ci row must be killed. Equivalent, waived and known rows are run and
# reported, and their reasons are in the mutant document.
printf 'id\tunit\ttest\tstatus\tresult\tdetail\n' >"$results"
declare -A count
bad=0
for id in "${ids[@]}"; do
  if [ -f "$out/$id.result" ]; then
    IFS=$'\t' read -r _ _ key row_status result detail <"$out/$id.result"
  else
    key=${test[$id]} row_status=${status[$id]} result="no-result" detail="row did not finish"
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "${unit[$id]}" "$key" "$row_status" "$result" "$detail" \
    >>"$results"
  printf '%-4s %-9s %-28s %-10s %-12s %s\n' "$id" "${unit[$id]}" "$key" "$row_status" "$result" "$detail"
  count[$result]=$((${count[$result]:-0} + 1))
  if [ "$row_status" = "ci" ] && [ "$result" != "killed" ]; then
    bad=$((bad + 1))
  fi
done

summary=""
for result in killed survived time-out no-result build-error not-judged line-gone; do
  summary+="${count[$result]:-0} $result, "
done
echo "${#ids[@]} rows: ${summary%, }"
total() {
  cat "$@" 2>/dev/null | awk '{ sum += $1 + $2 } END { printf "%d", sum }'
}
echo "CPU seconds: $(total "$out"/*/build.cpu) of row builds, $(total "$out"/*/run.cpu) of row runs," \
  "$(total "$out"/base-runs/*.cpu) of baseline runs"
echo "$bad ci rows not killed (results in $results)"
[ $bad -eq 0 ]
