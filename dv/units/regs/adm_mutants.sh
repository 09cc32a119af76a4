#!/bin/bash
# Deliberate test bugs of the 8192-point register rules, each applied to a copy of rtl/regs and
# of the shared package
#
#   name            file                     deliberate bug
#   raw_unload      hth_pkg.sv               raw 8192-point unload beside 64 points charged 7,808 cycles
#   cost13          hth_regs_adm_terms.sv    cost term cut to 13 bits
#   beats12         hth_regs_pkg.sv          beat field of 12 bits
#   no_old          hth_regs_adm.sv          old set after a taken commit not counted
#   no_pending_old  hth_regs_adm.sv          pending or checked commit counted with its new set only
#   no_freeze       hth_regs_hold.sv         old set may end during a check
#   win_one_table   hth_regs_gather.sv       8192-point set counted on its own table only
#   win_odd         hth_regs_check.sv        odd table accepted at 8192 points
#   trace_4096      hth_regs_check.sv        a trace of 4096 points sized as no points
#
# Usage: dv/units/regs/adm_mutants.sh [BUILD folder], from the repository root. Each copy must
# fail regs_adm; the script exits 1 if one passes or cannot be made.
set -u
out=${1:-build/adm_mutants}
mkdir -p "$out"
status=0

run() {
  local name=$1 file=$2 from=$3 to=$4
  local dir=$out/$name
  rm -rf "$dir"
  mkdir -p "$dir/rtl"
  cp rtl/regs/*.sv rtl/pkg/hth_pkg.sv "$dir/rtl/"
  echo "adm_mutants: $name, $file"
  if ! python3 - "$dir/rtl/$file" "$from" "$to" <<'PY'
import sys
path, old, new = sys.argv[1:]
text = open(path).read()
if text.count(old) != 1:
    sys.exit(f"{path}: the line to change occurs {text.count(old)} times")
open(path, "w").write(text.replace(old, new))
PY
  then
    echo "adm_mutants: $name could not be made"
    status=1
    return
  fi
  local common files
  common=$(sed "s#rtl/pkg/hth_pkg.sv#$dir/rtl/hth_pkg.sv#" rtl/common.f | tr '\n' ' ')
  files=$(sed "s#rtl/regs/#$dir/rtl/#" rtl/regs/regs.f | tr '\n' ' ')
  make --no-print-directory BUILD="$dir" test-regs_adm \
    regs_adm_FILES="$common $files dv/units/regs/tb_regs_adm.sv" > "$dir/make.log" 2>&1
  if grep -q '^fail' "$dir/test/regs_adm.result" 2>/dev/null; then
    echo "adm_mutants: $name caught, $(grep -c '^ERROR' "$dir/test/regs_adm.log") errors"
  else
    echo "adm_mutants: $name NOT caught"
    status=1
  fi
}

run raw_unload hth_pkg.sv "'{343, 457, 717, 1165, 2142, 3831, 7482, 10302}," \
  "'{343, 457, 717, 1165, 2142, 3831, 7482, 7808},"
run cost13 hth_regs_adm_terms.sv "term.cost       = COST_W'(wide.cost);" \
  "term.cost       = COST_W'(wide.cost[12:0]);"
run beats12 hth_regs_pkg.sv "ADM_BEAT_W = REC_BEATS_W;" "ADM_BEAT_W = 12;"
run no_old hth_regs_adm.sv "cand[ch].has_old = counted_r[ch] && (i_hold[ch] || opens_old);" \
  "cand[ch].has_old = counted_r[ch] && opens_old;"
run no_pending_old hth_regs_adm.sv "opens_old = use_shadow && " "opens_old = 1'b0 && use_shadow && "
run no_freeze hth_regs_hold.sv \
  "end else if (hold_r[ch] && (done_r[ch] || new_seen[ch]) && i_freeze) begin" \
  "end else if (1'b0) begin"
run win_one_table hth_regs_gather.sv \
  "return (cfg.win_table[1] == table_sel[1]) && (enable != 2'b00);" \
  "return (cfg.win_table == table_sel) && (enable != 2'b00);"
run win_odd hth_regs_check.sv "win_ok = !i_cfg.win_table[0] && (i_cfg.win_base == '0);" \
  "win_ok = (i_cfg.win_base == '0);"
run trace_4096 hth_regs_check.sv "(i_cfg.log2p <= 4'(LOG2P_MAX)) ? (N_W'(1) << i_cfg.log2p)" \
  "(i_cfg.log2p < 4'(LOG2P_MAX)) ? (N_W'(1) << i_cfg.log2p)"

exit $status
