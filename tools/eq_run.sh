#!/usr/bin/env bash
# Equivalence of the sign-off netlist with the RTL
# Usage: eq_run.sh SIGNOFF_DIR SUMMARY [ROUTED_NETLIST]
#
# SIGNOFF_DIR holds src/ and synth/ from signoff_synth.sh. The synthesized
# netlist is proved against a reference written from the exported RTL, with
# the SRAM macros as library cells compared at their pins and the synthesis
# stages as hints. A routed netlist, when given, is then proved against the
# synthesized one. Only a proof passes.

set -uo pipefail

dir=${1:?sign-off folder}
summary=${2:?summary file}
routed=${3:-}

dir=$(cd "$dir" && pwd -P)
top=$(cat "$dir/top" 2> /dev/null || echo hth_rtsa)
ref=${PDK_ROOT:-/opt/pdk}/ihp-sg13g2/libs.ref
std_lib=$ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
mapfile -t sram_libs < <(ls "$ref"/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib)
budget=${EQ_BUDGET_S:-5400}
threads=${EQ_THREADS:-4}
rss=${EQ_RSS_GB:-18}

for tool in gatesyn eqcheck; do
  command -v $tool > /dev/null || { echo "eqcheck: $tool not found"; exit 1; }
done
for f in "$dir/synth/$top.v" "$dir/synth/stages/ladder.txt" "$dir/synth/cells.txt" "$dir/synth/seconds" \
  "$dir/commit" "$dir/rtl_commit" "$dir/src/rtl/hth_rtsa.f" "$std_lib"; do
  [ -f "$f" ] || { echo "eqcheck: missing $f"; exit 1; }
done
[ ${#sram_libs[@]} -gt 0 ] || { echo "eqcheck: no SRAM libraries in $ref/sg13g2_sram/lib"; exit 1; }

# Write the liberty list of a job
lib_list() {
  local first=1
  printf '['
  for lib in "$std_lib" "${sram_libs[@]}"; do
    [ $first -eq 1 ] || printf ', '
    printf "'%s'" "$lib"
    first=0
  done
  printf ']'
}

# Run one job in its folder and keep its verdict: folder, label
run_job() {
  local work=$1 label=$2 start rc
  start=$(date +%s)
  echo "eqcheck $label: running, budget $budget s"
  (cd "$work" && eqcheck --config job.yaml) > "$work/run.out" 2>&1
  rc=$?
  echo "$rc $(($(date +%s) - start))" > "$work/result"
  grep -m 1 'Verdict:' "$work/run.out" | sed -e 's/^.*Verdict: *//' > "$work/verdict"
  [ -s "$work/verdict" ] || echo "no verdict line (exit $rc)" > "$work/verdict"
  echo "eqcheck $label: exit $rc after $(($(date +%s) - start)) s: $(cat "$work/verdict")"

  # Take the compared points and resources from the report, which a pass must have
  python3 - "$work/report.json" > "$work/figures" << 'PY' || { echo "  not a pass, or the report could not be read" >> "$work/figures"; [ $rc -ne 0 ] || rc=5; }
import json, sys
report = json.load(open(sys.argv[1]))
comparison = report["comparison"]
counted = report["counted"]
resources = report["resources"]
print(f"  compare points: {comparison['compare_points_compared']} of {comparison['compare_points_comparable']}, "
      f"{comparison['differences_found']} differences")
print(f"  outputs compared: {counted['outputs_compared']}, macro pins compared: {counted['box_pins_compared']}")
print(f"  registers: {counted['stores'][0]} in the golden, {counted['stores'][1]} in the candidate")
print(f"  resources: {resources['wall_s']:.0f} s wall, {resources['peak_rss_mb']} MB peak, "
      f"{resources['hardware_threads']} threads")
print(f"  assumptions: {'; '.join(report['assumes'])}")
if report["exit_code"] != 0 or report["verdict"] != "EQUIVALENT":
    sys.exit(1)
PY
  echo "$rc $(($(date +%s) - start))" > "$work/result"
  return $rc
}

# Reference of the RTL, netlist and stages one folder below the working folder
work=$dir/eq
rm -rf "$work"
mkdir -p "$work/in"
cp -l "$dir/synth/$top.v" "$work/in/net.v"
cp -al "$dir/synth/stages" "$work/in/stages"
echo "eqcheck: writing the reference"
# Keep every macro in the reference, because synthesis keeps a macro whose read data nothing uses (the
# padding slice of a RAM wider than its entries) and the checker refuses a box without a partner
lib_args=()
for lib in "$std_lib" "${sram_libs[@]}"; do lib_args+=(--lib "$lib"); done
(cd "$dir/src" && gatesyn ref --top "$top" "${lib_args[@]}" -D HTH_SRAM_MACROS --all-boxes \
  -o "$work/in/ref.v" --findings "$work/in/findings.txt" -f rtl/hth_rtsa.f) > "$work/ref.log" 2>&1 || {
  tail -n 20 "$work/ref.log"
  echo "eqcheck: the reference could not be written"
  exit 1
}

# The reference holds x (reads past an end, x constants), which the netlist may fill as it likes
cat > "$work/job.yaml" << EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: $top
verilog_design2_top: $top
liberty_files: $(lib_list)
mode: replace
golden_x: dont_care
coarse_cells: true
clock: [i_clk]
hints: ['in/stages']
report_json: report.json
log_file: eq.log
budget_wall_s: $budget
budget_rss_gb: $rss
threads: $threads
EOF
run_job "$work" "synthesized netlist against the RTL"
rc_synth=$?

# Routed netlist against the synthesized one
rc_routed=
if [ -n "$routed" ]; then
  rwork=$dir/eq_routed
  rm -rf "$rwork"
  mkdir -p "$rwork/in"
  if [ ! -f "$routed" ]; then
    echo "eqcheck: routed netlist $routed not found"
    echo "5 0" > "$rwork/result"
    echo "routed netlist not found: $routed" > "$rwork/verdict"
    rc_routed=5
  else
    cp "$routed" "$rwork/in/routed.v"
    cp -l "$dir/synth/$top.v" "$rwork/in/net.v"
    cat > "$rwork/job.yaml" << EOF
input_paths:
  - ['in/net.v']
  - ['in/routed.v']
verilog_design1_top: $top
verilog_design2_top: $top
liberty_files: $(lib_list)
mode: strict
clock: [i_clk]
ignored_cells: [${EQ_PHYSICAL_CELLS:-sg13g2_fill_1, sg13g2_fill_2, sg13g2_fill_4, sg13g2_fill_8, sg13g2_decap_4, sg13g2_decap_8, sg13g2_antennanp}]
report_json: report.json
log_file: eq.log
budget_wall_s: $budget
budget_rss_gb: $rss
threads: $threads
EOF
    run_job "$rwork" "routed netlist against the synthesized netlist"
    rc_routed=$?
  fi
fi

# Write the summary
read -r _ synth_seconds < "$work/result"
{
  echo "# Equivalence check, generated by tools/eq_run.sh (make eqcheck). Do not edit."
  echo "top: $top"
  echo "revision: $(cat "$dir/commit")"
  echo "rtl last changed: $(cat "$dir/rtl_commit")"
  echo "checker: $(eqcheck --version 2>&1 | head -n 1)"
  echo "synthesis: $(gatesyn --version 2>&1 | head -n 1), $(cat "$dir/synth/seconds") s"
  echo
  echo "synthesized netlist against the RTL"
  echo "  netlist: $(awk '/cells$/ { print $1 }' "$dir/synth/cells.txt") cells, of which $(grep -c '^ *RM_IHPSG13_' "$work/in/net.v") SRAM macros compared at their pins"
  echo "  reference findings: $(awk '$1 == "x" { n++ } END { print n + 0 }' "$work/in/findings.txt") x values in the RTL, taken as don't care"
  echo "  job: flat, mode replace, golden_x dont_care, clock i_clk, every macro kept, synthesis stages as hints"
  echo "  exit: $(cut -d' ' -f1 "$work/result")"
  echo "  time: $synth_seconds s"
  echo "  verdict: $(cat "$work/verdict")"
  cat "$work/figures"
  echo
  echo "routed netlist against the synthesized netlist"
  if [ -z "$routed" ]; then
    echo "  not run: no routed netlist was given (ROUTED_NETLIST)"
  else
    read -r _ routed_seconds < "$dir/eq_routed/result"
    echo "  netlist: $routed"
    echo "  job: mode strict, registers paired, fill, decap and antenna cells ignored"
    echo "  exit: $rc_routed"
    echo "  time: $routed_seconds s"
    echo "  verdict: $(cat "$dir/eq_routed/verdict")"
    cat "$dir/eq_routed/figures" 2> /dev/null
  fi
} > "$summary"
cat "$summary"

[ "$rc_synth" -eq 0 ] && { [ -z "$routed" ] || [ "$rc_routed" -eq 0 ]; }
