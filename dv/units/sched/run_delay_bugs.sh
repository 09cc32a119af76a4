#!/usr/bin/env bash
# Deliberate test bugs of the round robin, run against the wait bound check

set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD:-build}
out=$root/$build/delay_bugs
test=${DELAY_TEST:-sched_drr_long_hold}
bugs=(starve_ch4 skip8_ch4 skip2_ch4)

# Edit the deficit round robin of a copy for one bug
apply_bug() {
  python3 - "$1" "$2" <<'PY'
import sys
bug, path = sys.argv[1], sys.argv[2]
s = open(path).read()
before = s
if bug == "starve_ch4":
    # Channel 4 is picked only when no other head is eligible
    s = s.replace("      debt[e] = i_req[e] & lendable;\n",
                  "      debt[e] = i_req[e] & lendable;\n"
                  "      if ((i_req[e] & 8'hEF) != '0) begin\n"
                  "        cand[e][4] = 1'b0;\n"
                  "        debt[e][4] = 1'b0;\n"
                  "      end\n")
elif bug in ("skip8_ch4", "skip2_ch4"):
    # Channel 4 receives one addition of quanta in eight, or in two
    mask = "3'd7" if bug == "skip8_ch4" else "3'd1"
    s = s.replace("  logic                              jump_r;\n",
                  "  logic                              jump_r;\n"
                  "  logic [2:0]                        skip_r;\n"
                  "  always_ff @(posedge i_clk)\n"
                  "    if (!i_rst_n) skip_r <= '0;\n"
                  "    else if (jump_r && i_drr_head[4]) skip_r <= skip_r + 1'b1;\n")
    s = s.replace("      if (jump_r && i_drr_head[ch]) begin\n",
                  "      if (jump_r && i_drr_head[ch] && !(ch == 4 && (skip_r & " + mask + ") != '0)) begin\n")
# Refuse a bug whose edits did not all apply
if s == before or ("skip" in bug and "ch == 4 && (skip_r" not in s):
    sys.exit(1)
open(path, "w").write(s)
PY
}

mkdir -p "$out"
caught=0
for bug in "${bugs[@]}"; do
  copy=$out/$bug
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r "$root/rtl" "$copy/rtl"
  echo "delay bug $bug: applying to a copy of rtl/sched/hth_sched_drr.sv"
  if ! apply_bug "$bug" "$copy/rtl/sched/hth_sched_drr.sv"; then
    echo "delay bug $bug: FAIL, the edit did not apply"
    continue
  fi
  sed -e "s|^rtl/|$copy/rtl/|" "$root/rtl/common.f" > "$copy/rtl/common.f"
  sed -e "s|^rtl/|$copy/rtl/|" "$root/rtl/sched/sched.f" > "$copy/rtl/sched/sched.f"
  files="-f $copy/rtl/common.f -f $copy/rtl/sched/sched.f dv/formal/hth_formal_sched_bound.sv"
  files="$files dv/units/sched/tb_sched.sv"
  # Cap the test log, because a starved channel fails the bound assertion in every cycle
  echo "delay bug $bug: running test-$test"
  (cd "$root" && ulimit -f 262144 && make --no-print-directory BUILD="$build/delay_bugs/$bug/build" \
    "test-$test" "${test}_FILES=$files") > "$copy/run.log" 2>&1
  log=$out/$bug/build/test/$test.log
  if [ ! -f "$log" ]; then
    echo "delay bug $bug: FAIL, no test log"
    continue
  fi
  waits=$(grep -c "unreserved head waited" "$log")
  bound=$(grep -c "a_sched_bound" "$log")
  grep '^RESULT sched_hold_free_wait\|^RESULT sched_free_wait' "$log" | sed 's/^/  /'
  rm -rf "$copy/rtl"
  if [ "$waits" -gt 0 ] || [ "$bound" -gt 0 ]; then
    echo "delay bug $bug: caught by the wait bound ($waits testbench errors, $bound assertion errors)"
    caught=$((caught + 1))
  elif grep -q '^TEST PASSED' "$log" && ! grep -q 'ERROR' "$log"; then
    echo "delay bug $bug: survived, the test passed"
  else
    echo "delay bug $bug: failed by another check, not by the wait bound"
    grep -m 3 'ERROR' "$log" | sed 's/^/  /'
  fi
done
echo "delay bugs: $caught of ${#bugs[@]} caught by the wait bound"
