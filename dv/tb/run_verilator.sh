#!/bin/bash
# Build the top-level testbench in Verilator and run one test
#
# usage: dv/tb/run_verilator.sh TEST [DUT_FILES...]
# The DUT files default to the file list of the block. SEED (default 1) seeds the
# random initial values and the test.

set -euo pipefail
test_name=${1:?usage: run_verilator.sh TEST [DUT_FILES...]}
shift
build=${BUILD:-build/tb}/verilator
if [ $# -eq 0 ]; then
  set -- -f rtl/hth_rtsa.f
fi

mkdir -p "$build"
echo "verilator: building tb_top in $build"
verilator --binary --timing --assert --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
  --top-module tb_top -Mdir "$build" "$@" -f dv/tb/tb.f dv/model/hth_model.c dv/model/hth_model_hist.c dv/model/hth_model_zoom.c \
  -CFLAGS "-I$PWD/dv/model -O1" -j "$(nproc)" > "$build/build.log" 2>&1 || {
  tail -n 30 "$build/build.log"
  echo "TEST FAILED $test_name: the Verilator build failed"
  exit 1
}
echo "verilator: running $test_name"
"$build/Vtb_top" +test="$test_name" +verilator+seed+"${SEED:-1}" +verilator+rand+reset+2 | tee "$build/$test_name.log"
grep -q '^TEST PASSED' "$build/$test_name.log" && ! grep -q '^TEST FAILED' "$build/$test_name.log"
