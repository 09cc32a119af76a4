#!/bin/bash
# Verilator builds, runs and coverage report
#
# usage: run_coverage.sh build BENCH TOP FILES C_FILES
#        run_coverage.sh run TEST BENCH TOP SEED PLUSARGS
#        run_coverage.sh report TESTS SKIPPED

set -uo pipefail
cd "$(dirname "$0")/../.."
out=${COV_OUT:-build/cov}
run_limit=${COV_RUN_LIMIT:-3600}
waivers=dv/coverage/waivers.txt
bins_listed=doc/verification.rst

need() {
  for tool in "$@"; do
    command -v "$tool" > /dev/null || { echo "coverage: ERROR missing tool $tool"; exit 1; }
  done
}

# Run a bench's make with jobs of its own when COV_BUILD_JOBS is set, else with the
# slots of the calling make, else with one job a core
compile() {
  local dir=$1 top=$2
  shift 2
  if [ -n "${COV_BUILD_JOBS:-}" ]; then
    MAKEFLAGS= make -C "$dir" -j "$COV_BUILD_JOBS" -f "V$top.mk" "$@"
  elif [[ "${MAKEFLAGS:-}" == *jobserver* ]]; then
    make -C "$dir" -f "V$top.mk" "$@"
  else
    make -C "$dir" -j "$(nproc)" -f "V$top.mk" "$@"
  fi >> "$dir/build.log" 2>&1
}

# Copy Verilator's runtime objects into a bench. The first bench that gets here
# compiles them for all, keyed by the switches and flags that they depend on, and
# the copies are touched because make rebuilds them when older than the bench's
# makefile.
runtime() {
  local dir top=$2 key shared objects
  dir=$(cd "$1" && pwd)
  shift 2
  objects=$(awk '/^VM_GLOBAL_(FAST|SLOW) \+=/ { on = 1; next } on && !NF { on = 0 }
    on && $1 != "\\" { print $1 ".o" }' "$dir/V${top}_classes.mk")
  [ -n "$objects" ] || { echo "coverage: no runtime objects in $dir/V${top}_classes.mk" >> "$dir/build.log"; return 1; }
  key=$({
    verilator --version
    grep -E '^VM_[A-Z0-9_]+ = ' "$dir/V${top}_classes.mk"
    sed -n '/^VM_USER_CFLAGS/,/^$/p' "$dir/V$top.mk"
    echo "$@"
  } | md5sum | cut -c1-12)
  shared=$(cd "$out/build" && pwd)/runtime_$key
  (
    flock 9
    if [ ! -f "$shared/done" ]; then
      # shellcheck disable=SC2086
      compile "$dir" "$top" "$@" $objects || exit 1
      mkdir -p "$shared"
      (cd "$dir" && cp $objects "$shared/") && touch "$shared/done"
    fi
  ) 9> "$out/build/runtime.lock" || return 1
  # shellcheck disable=SC2086
  (cd "$shared" && cp $objects "$dir/" && cd "$dir" && touch $objects)
}

# Verilate a bench with coverage, assertions and random initial values, then
# compile it with the jobs of the calling make
build() {
  local bench=$1 top=$2 files=$3 csrc=$4
  local dir=$out/build/$bench start status
  need verilator make
  rm -rf "$dir"
  mkdir -p "$dir"
  start=$(date +%s)
  echo "coverage: building $bench ($top)"

  # shellcheck disable=SC2086
  verilator --cc --exe --main --timing --assert --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
    --coverage-line --coverage-user --top-module "$top" -Mdir "$dir" \
    dv/coverage/coverage.vlt $files $csrc -CFLAGS "-I$PWD/dv/model" > "$dir/build.log" 2>&1
  status=$?

  # Join the generated files into about 16 compiles, because one compile a file
  # would load the precompiled header of tb_top (over 100 MB) 400 times. Files that
  # hold only testbench processes go with the code that runs once (construction
  # and initial values), which is compiled without optimization: the processes of
  # tb_regs_adm, with every task inlined, took six times longer at -O1.
  local classes=()
  if [ $status -eq 0 ]; then
    mapfile -t classes < <(python3 dv/coverage/group_classes.py "$dir" "V$top" 2>> "$dir/build.log")
    grep -q '^VM_CLASSES_FAST=' <<< "${classes[0]:-}" || status=1
    printf '%s\n' "${classes[@]}" | grep '^#' >> "$dir/build.log"
    classes=("${classes[@]:0:2}")
  fi

  # Compile the runtime once for every bench, then the bench
  local opt=(OPT_FAST="${COV_OPT_FAST:--O1}" OPT_GLOBAL="${COV_OPT_GLOBAL:--O1}" OPT_SLOW=-O0)
  if [ $status -eq 0 ]; then
    runtime "$dir" "$top" "${opt[@]}"
    status=$?
  fi
  if [ $status -eq 0 ]; then
    compile "$dir" "$top" "${opt[@]}" "${classes[@]}"
    status=$?
  fi
  if [ $status -eq 0 ] && [ -x "$dir/V$top" ]; then
    echo "coverage: built $bench in $(($(date +%s) - start)) s"
    return 0
  fi
  echo "coverage: ERROR build of $bench failed, log $dir/build.log"
  tail -n 15 "$dir/build.log"
  return 1
}

# Run one test on its bench, from random initial values drawn from its seed, and write
# its verdict. With TEST_OUT set, also write NAME.result and NAME.log there for the test
# report.
run() {
  local name=$1 bench=$2 top=$3 seed=$4 plusargs=$5
  local log=$out/run/$name.log start rc verdict
  mkdir -p "$out/run" "$out/dat" "$out/test"
  rm -f "$out/run/$name.verdict" "$out/dat/$name.dat"
  echo "test $name: running on $bench"
  start=$(date +%s)
  # shellcheck disable=SC2086
  timeout "$run_limit" "$out/build/$bench/V$top" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    $plusargs +verilator+coverage+file+"$out/dat/$name.dat" > "$log" 2>&1
  rc=$?
  verdict=PASS
  if [ $rc -ne 0 ] || ! grep -q '^TEST PASSED' "$log" || grep -q '^TEST FAILED' "$log"; then
    verdict="FAIL (exit $rc)"
  fi
  [ $rc -eq 124 ] && verdict="FAIL (stopped after $run_limit s)"
  echo "$name|$verdict" > "$out/run/$name.verdict"
  if [ -n "${TEST_OUT:-}" ]; then
    mkdir -p "$TEST_OUT"
    cp "$log" "$TEST_OUT/$name.log"
    if [ "$verdict" = PASS ]; then echo pass; else echo fail; fi > "$TEST_OUT/$name.result"
  fi
  echo "test $name: $verdict ($(($(date +%s) - start)) s)"
  [ "$verdict" = PASS ] || tail -n 10 "$log"
  grep '^RESULT ' "$log"
  return 0
}

# Judge every run, merge the data and report the figures after the waivers
report() {
  local tests=$1 skipped=$2 name verdict status=0 known count=0 result
  need verilator_coverage python3
  [ -f "$waivers" ] || { echo "coverage: ERROR missing $waivers"; exit 1; }
  known=" $(sed -e 's/#.*//' dv/known_failures.txt 2> /dev/null | xargs) "
  for name in $skipped; do
    echo "coverage: no coverage from $name, its file list holds no RTL"
  done

  for name in $tests; do
    count=$((count + 1))
    verdict=$(cut -d'|' -f2 "$out/run/$name.verdict" 2> /dev/null || echo "FAIL (no verdict)")
    # A listed failure that stops before its end leaves no data, and only its failure is known
    if [ ! -s "$out/dat/$name.dat" ]; then
      if [[ "$known" == *" $name "* ]] && [[ "$verdict" != PASS ]]; then
        echo "coverage: note $name: no coverage data from this known failure, none counted"
      else
        echo "coverage: ERROR $name: no coverage data"
        status=1
      fi
    fi
    case "$verdict" in
      PASS) ;;
      *"no verdict"*)
        echo "coverage: ERROR $name: $verdict"
        status=1
        ;;
      *)
        if [[ "$known" == *" $name "* ]]; then
          echo "coverage: note $name: $verdict, a known failure, its coverage data counted if any"
        else
          echo "coverage: ERROR $name: $verdict"
          status=1
        fi
        ;;
    esac
  done
  [ $count -gt 0 ] || { echo "coverage: ERROR no tests listed"; exit 1; }

  # Merge the data of the listed tests only
  local dats=()
  for name in $tests; do
    [ -s "$out/dat/$name.dat" ] && dats+=("$out/dat/$name.dat")
  done
  [ ${#dats[@]} -gt 0 ] || { echo "coverage: ERROR no coverage data"; exit 1; }
  rm -rf "$out/annotated"
  verilator_coverage --write "$out/merged.dat" "${dats[@]}" > "$out/merge.log" 2>&1 ||
    { echo "coverage: ERROR merge failed, log $out/merge.log"; exit 1; }
  verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" \
    > "$out/annotate.log" 2>&1 || { echo "coverage: ERROR annotation failed, log $out/annotate.log"; exit 1; }
  echo "coverage: merged ${#dats[@]} data files of $count tests into $out/merged.dat"

  python3 dv/coverage/cov_report.py "$out/merged.dat" "$waivers" --uncovered "$out/uncovered.txt" \
    --bins-listed "$bins_listed" |
    tee "$out/report.txt"
  result=${PIPESTATUS[0]}
  [ "$result" -eq 2 ] && { echo "coverage: ERROR the figures could not be computed"; exit 1; }
  [ "$result" -ne 0 ] && { echo "coverage: a figure is below the target or a cover bin was missed"; status=1; }
  echo "coverage: done, exit $status"
  exit $status
}

usage() {
  echo "usage: run_coverage.sh build BENCH TOP FILES C_FILES | run TEST BENCH TOP SEED PLUSARGS |"
  echo "       report TESTS SKIPPED"
  exit 2
}

step=${1:-}
shift || true
case "$step:$#" in
  build:4) build "$@" ;;
  run:5) run "$@" ;;
  report:2) report "$@" ;;
  *) usage ;;
esac
