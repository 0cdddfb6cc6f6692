#!/usr/bin/env bash
# =============================================================================
# nr_coverage.sh
# Coverage builds, suite run, merge and report
# =============================================================================
set -u -o pipefail

cov=${1:-build}/cov
jobs=${2:-2}
verilator=${VERILATOR:-verilator}
waivers=dv/tests/cases/coverage_waivers.txt
cover_file=dv/tb/nr_tb_cover.sv
suite=${NR_COVERAGE_SUITE:-dv/tests/cases/coverage.txt}
vflags=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT
  --x-assign unique --x-initial unique -j "$jobs" --coverage-line --coverage-user)
failed=()

# Verilator 5.052 has no --coverage-branch. Its line coverage already records
# both arms of every if and conditional as branch points.
if "$verilator" --help 2>/dev/null | grep -q -- '--coverage-branch'; then
  vflags+=(--coverage-branch)
fi

for tool in "$verilator" verilator_coverage python3; do
  command -v "$tool" >/dev/null || { echo "FAIL  $tool not found"; exit 1; }
done
for file in "$waivers" "$cover_file" "$suite"; do
  [ -f "$file" ] || { echo "FAIL  $file missing"; exit 1; }
done

rm -rf "$cov/data" "$cov/annotate"
mkdir -p "$cov/data"
data=$(cd "$cov/data" && pwd)

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------

# The suite runs <dir>/Vtb and top/Vnr_tb_top. Each is a wrapper that names a
# coverage file after the test and seed, so that runs do not overwrite each
# other's data and the suite script stays as make test runs it.
wrapper() {
  local path=$1 name=$2
  cat >"$path" <<EOF
#!/usr/bin/env bash
name=$name
seed=1
for arg in "\$@"; do
  case "\$arg" in +test=*) name=\${arg#+test=} ;; +seed=*) seed=\${arg#+seed=} ;; esac
done
exec "\$(dirname "\$0")/$(basename "$path").bin" "\$@" "+verilator+coverage+file+$data/\$name.\$seed.dat"
EOF
  chmod +x "$path"
}

# A build is kept while its command is unchanged and no source under rtl or
# its own testbench folders is newer
build() {
  local label=$1 dir=$2 bin=$3 sources=$4
  shift 4
  local command="${vflags[*]} $* -Mdir $dir -o $bin.bin"
  mkdir -p "$dir"
  # shellcheck disable=SC2086
  if [ -x "$dir/$bin.bin" ] && [ "$(cat "$dir/command.txt" 2>/dev/null)" = "$command" ] \
    && [ -z "$(find rtl $sources -type f -newer "$dir/$bin.bin" \( -name '*.sv' -o -name '*.svh' \
      -o -name '*.f' -o -name '*.c' -o -name '*.cpp' -o -name '*.h' -o -name '*.mk' \) -print -quit)" ]; then
    echo "KEEP  $label"
    wrapper "$dir/$bin" "$label"
    return
  fi
  rm -f "$dir/$bin" "$dir/$bin.bin" "$dir/command.txt"
  echo "BUILD $label"
  if "$verilator" "${vflags[@]}" "$@" -Mdir "$dir" -o "$bin.bin" >"$dir/build.log" 2>&1; then
    echo "$command" >"$dir/command.txt"
    wrapper "$dir/$bin" "$label"
  else
    tail -20 "$dir/build.log"
    failed+=("build of $label, log $dir/build.log")
  fi
}

for tb in dv/unit/*/tb.f; do
  unit=$(basename "$(dirname "$tb")")
  top=$(sed -n 's|^// top: *||p' "$tb" | head -1)
  build "$unit" "$cov/unit/$unit" Vtb "dv/unit dv/tb/nr_tb_dpi.cpp" -f "$tb" --top-module "${top:-${unit}_tb}" \
    -MAKEFLAGS "-f $PWD/dv/unit/nr_unit_build.mk"
done

mapfile -t rtl_srcs < <(sed -e 's/#.*//' rtl/nr_top.f | tr -s ' \t' '\n' | sed '/^$/d')
build top "$cov/top" Vnr_tb_top "dv/tb dv/refmodel" --output-groups 0 -MAKEFLAGS "OPT_FAST=-O2 -f $PWD/dv/tb/nr_tb_build.mk" \
  -Irtl/common "${rtl_srcs[@]}" -f dv/tb/tb.f "$cover_file" --top-module nr_tb_top

# -----------------------------------------------------------------------------
# Suite
# -----------------------------------------------------------------------------

# Every unit testbench on its three seeds, and the top-level runs listed in
# the coverage suite file
NR_SUITE=$suite dv/scripts/nr_run_suite.sh "$cov" | tee "$cov/suite.log"

# Only passing runs count. A known-issue failure is listed but not merged.
# A result line is the verdict, the wall and CPU times, the run as
# name:seed, and for a failure its reason. The summary at the end repeats
# the failures, so each run is taken once.
runs=()
declare -A seen=()
while read -r line; do
  [[ $line =~ ^(PASS|FAIL|KNOWN) ]] || continue
  [[ $line =~ ^(PASS|FAIL|KNOWN)\ +(.*\ CPU|no\ time)\ +([^ ]+) ]] || {
    failed+=("unparsed result line: $line")
    continue
  }
  verdict=${BASH_REMATCH[1]}
  name=${BASH_REMATCH[3]}
  [ -z "${seen[$name]:-}" ] || continue
  seen[$name]=1
  case "$verdict" in
    PASS)
      file=$data/${name%%:*}.${name##*:}.dat
      if [ -s "$file" ]; then
        runs+=("$file")
      else
        failed+=("run $name passed but left no coverage data")
      fi
      ;;
    FAIL) failed+=("run $name") ;;
    KNOWN) echo "NOTE  $name is a known issue, its coverage is not merged" ;;
  esac
done <"$cov/suite.log"

# -----------------------------------------------------------------------------
# Merge and report
# -----------------------------------------------------------------------------

status=0
if [ ${#runs[@]} -eq 0 ]; then
  failed+=("no passing run to merge")
else
  echo "MERGE ${#runs[@]} runs"
  if verilator_coverage --write "$cov/merged.dat" "${runs[@]}" >"$cov/merge.log" 2>&1 \
    && verilator_coverage --annotate "$cov/annotate" "$cov/merged.dat" >>"$cov/merge.log" 2>&1; then
    python3 dv/scripts/nr_coverage_report.py "$cov/merged.dat" --waivers "$waivers" \
      --cover-file "$cover_file" --design rtl/nr_top.f --uncovered "$cov/uncovered.txt" \
      || status=1
  else
    cat "$cov/merge.log"
    failed+=("merge, log $cov/merge.log")
  fi
fi

echo
for item in "${failed[@]}"; do
  echo "FAIL  $item"
done
[ ${#failed[@]} -eq 0 ] && [ $status -eq 0 ] && echo "coverage: PASS" && exit 0
echo "coverage: FAIL"
exit 1
