#!/usr/bin/env bash
# Sign-off netlist of one revision
# Usage: signoff_synth.sh REVISION OUT_DIR [TOP [CONSTRAINTS]]
#
# Exports rtl/, dv/ and syn/ of the revision into OUT_DIR/src, then synthesizes
# the block (or one unit as TOP) with the flow of make synth, keeping the inner
# stages for the equivalence checker. A netlist built from the same rtl/, dv/ and syn/ is
# reused.

set -euo pipefail

rev=${1:?revision}
out=${2:?output folder}
top=${3:-hth_rtsa}
sdc=${4:-syn/hth_rtsa.sdc}
repo=$(git rev-parse --show-toplevel)
tools=$repo/tools
commit=$(git -C "$repo" rev-parse "$rev^{commit}")
sources="$(git -C "$repo" rev-parse "$commit:rtl" "$commit:dv" "$commit:syn" | tr '\n' ' ')$top $sdc"

mkdir -p "$out"
out=$(cd "$out" && pwd -P)

# Let one run at a time build the netlist of these sources
exec 9> "$out.lock"
flock 9

# Reuse the netlist of the same sources
if [ -f "$out/sources" ] && [ "$(cat "$out/sources")" = "$sources" ] && [ -f "$out/synth/$top.v" ]; then
  echo "signoff synth: netlist of the sources of $commit already built at $(cat "$out/commit")"
  exit 0
fi
rm -rf "$out/src" "$out/synth" "$out/commit" "$out/sources" "$out/top"

# Export the sources of the revision
echo "signoff synth: exporting $commit"
mkdir -p "$out/src"
git -C "$repo" archive "$commit" rtl dv syn | tar -x -C "$out/src"
git -C "$repo" log -1 --format='%H %cI' "$commit" -- rtl > "$out/rtl_commit"

# Synthesize with the stages kept
echo "signoff synth: synthesizing $top, log $out/synth/synth.log"
mkdir -p "$out/synth"
start=$(date +%s)
(
  cd "$out/src"
  PDK_ROOT=${PDK_ROOT:-/opt/pdk} SYNTH_THREADS=${SYNTH_THREADS:-6} \
    gatesyn "$tools/signoff_synth.tcl" "$top" rtl/hth_rtsa.f "$sdc" \
    "$out/synth" "$out/synth/stages"
) > "$out/synth/synth.log" 2>&1 || {
  tail -n 20 "$out/synth/synth.log"
  echo "signoff synth: synthesis failed, log $out/synth/synth.log"
  exit 1
}
if [ ! -s "$out/synth/$top.v" ] || [ ! -d "$out/synth/stages" ]; then
  echo "signoff synth: no netlist or no stages in $out/synth"
  exit 1
fi
echo "$(($(date +%s) - start))" > "$out/synth/seconds"
echo "$top" > "$out/top"
echo "$commit" > "$out/commit"
echo "$sources" > "$out/sources"
echo "signoff synth: done in $(cat "$out/synth/seconds") s, $(awk '/cells$/ { print $1 }' "$out/synth/cells.txt") cells"
