#!/bin/bash
# Line and branch coverage of the RTL in Verilator

set -uo pipefail
cd "$(dirname "$0")/../.."
out=${COV_BUILD:-build/cov}
jobs=${JOBS:-$(nproc)}
run_limit=${COV_RUN_LIMIT:-1500}
waivers=dv/coverage/waivers.txt
start=$(date +%s)

say() { echo "coverage [$(($(date +%s) - start)) s]: $*"; }

for tool in verilator verilator_coverage python3 make; do
  command -v "$tool" > /dev/null || { say "ERROR missing tool $tool"; exit 1; }
done
[ -f "$waivers" ] || { say "ERROR missing $waivers"; exit 1; }

rm -rf "$out"/dat "$out"/run "$out"/annotated "$out"/src
mkdir -p "$out"/dat "$out"/run "$out"/src "$out"/test

# Read the test list from the makefiles
make -s --no-print-directory -f Makefile -f dv/coverage/tests_list.mk BUILD="$out" cov-list \
  > "$out/tests.txt" || { say "ERROR could not read the test list"; exit 1; }
known=$(sed -e 's/#.*//' dv/known_failures.txt 2> /dev/null | xargs)
say "$(wc -l < "$out/tests.txt") tests listed, known failures: ${known:-none}"

# Assign one build per distinct top, file list and C sources
: > "$out/builds.txt"
: > "$out/runs.txt"
declare -A build_of
while IFS='|' read -r name top files csrc seed plusargs; do
  if ! grep -q 'rtl/' <<< "$files"; then
    say "skip $name: its file list holds no RTL"
    continue
  fi
  # Bind the cover points to every build of the whole block
  if grep -q 'rtl/hth_rtsa.f' <<< "$files"; then
    files="$files dv/coverage/hth_cov_points.sv"
  fi
  key="$top|$files|$csrc"
  if [ -z "${build_of[$key]:-}" ]; then
    dir="$top"
    while grep -q "^$dir|" "$out/builds.txt"; do dir="${dir}_x"; done
    build_of[$key]=$dir
    echo "$dir|$top|$files|$csrc" >> "$out/builds.txt"
  fi
  echo "$name|${build_of[$key]}|$top|$seed|$plusargs" >> "$out/runs.txt"
done < "$out/tests.txt"

build_one() {
  IFS='|' read -r dir top files csrc <<< "$1"
  mkdir -p "$out/build/$dir"
  # shellcheck disable=SC2086
  if verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --coverage-line --coverage-user --top-module "$top" -Mdir "$out/build/$dir" \
    dv/coverage/coverage.vlt $files $csrc \
    -CFLAGS "-I$PWD/dv/model -O1" -j "$COV_BUILD_JOBS" > "$out/build/$dir/build.log" 2>&1; then
    echo "coverage: built $dir"
  else
    echo "coverage: ERROR build of $dir failed, log $out/build/$dir/build.log"
    tail -n 15 "$out/build/$dir/build.log"
    return 1
  fi
}

run_one() {
  IFS='|' read -r name dir top seed plusargs <<< "$1"
  local log="$out/run/$name.log" t0
  t0=$(date +%s)
  # shellcheck disable=SC2086
  timeout "$run_limit" "$out/build/$dir/V$top" +verilator+seed+"$seed" $plusargs \
    +verilator+coverage+file+"$out/dat/$name.dat" > "$log" 2>&1
  local rc=$?
  local verdict=PASS
  if [ $rc -ne 0 ] || ! grep -q '^TEST PASSED' "$log" || grep -q '^TEST FAILED' "$log"; then
    verdict="FAIL (exit $rc)"
  fi
  [ $rc -eq 124 ] && verdict="FAIL (stopped after $run_limit s)"
  if [ "$verdict" != PASS ] && grep -qw "$name" <<< " $COV_KNOWN "; then
    verdict="$verdict, a known failure"
  fi
  [ -s "$out/dat/$name.dat" ] || verdict="$verdict, no coverage data"
  echo "$name|$verdict" > "$out/run/$name.verdict"
  echo "coverage: ran $name in $(($(date +%s) - t0)) s: $verdict"
}
export -f build_one run_one
export out run_limit
export COV_KNOWN="$known"

# Build every bench, a few at a time, the whole block first
sort -t'|' -k2,2 -s "$out/builds.txt" | awk -F'|' '$2 == "tb_top"' > "$out/builds.sorted"
awk -F'|' '$2 != "tb_top"' "$out/builds.txt" >> "$out/builds.sorted"
mv "$out/builds.sorted" "$out/builds.txt"
parallel_builds=$(((jobs + 3) / 4))
export COV_BUILD_JOBS=$(((jobs + parallel_builds - 1) / parallel_builds))
say "building $(wc -l < "$out/builds.txt") benches, $parallel_builds at a time with $COV_BUILD_JOBS jobs each"
if ! tr '\n' '\0' < "$out/builds.txt" | xargs -0 -P "$parallel_builds" -I{} bash -c 'build_one "$1"' _ {}; then
  say "ERROR a build failed"
  exit 1
fi

# Run every test, one per core
say "running $(wc -l < "$out/runs.txt") tests, $jobs at a time"
tr '\n' '\0' < "$out/runs.txt" | xargs -0 -P "$jobs" -I{} bash -c 'run_one "$1"' _ {}

status=0
while IFS='|' read -r name _; do
  verdict=$(cut -d'|' -f2 "$out/run/$name.verdict" 2> /dev/null || echo "FAIL (no verdict)")
  case "$verdict" in
    PASS) ;;
    *"no coverage data"* | *"no verdict"*)
      say "ERROR $name: $verdict"
      status=1
      ;;
    *"known failure"*) say "note $name: $verdict, its coverage is counted" ;;
    *)
      say "ERROR $name: $verdict"
      status=1
      ;;
  esac
done < "$out/runs.txt"

# Merge the data and annotate the sources
dats=("$out"/dat/*.dat)
[ -s "${dats[0]}" ] || { say "ERROR no coverage data"; exit 1; }
verilator_coverage --write "$out/merged.dat" "${dats[@]}" > "$out/merge.log" 2>&1 ||
  { say "ERROR merge failed, log $out/merge.log"; exit 1; }
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" \
  > "$out/annotate.log" 2>&1 || { say "ERROR annotation failed, log $out/annotate.log"; exit 1; }
say "merged ${#dats[@]} data files into $out/merged.dat, annotated sources in $out/annotated"

# Report the figures of the RTL after the waivers
python3 dv/coverage/cov_report.py "$out/merged.dat" "$waivers" --uncovered "$out/uncovered.txt" |
  tee "$out/report.txt"
report=${PIPESTATUS[0]}
[ "$report" -eq 2 ] && { say "ERROR the figures could not be computed"; exit 1; }
[ "$report" -ne 0 ] && { say "a figure is below the target"; status=1; }
say "done in $(($(date +%s) - start)) s, exit $status"
exit $status
