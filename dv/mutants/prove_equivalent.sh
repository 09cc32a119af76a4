#!/usr/bin/env bash
# Prove one mutant equivalent to the design with eqy
#
# Usage: dv/mutants/prove_equivalent.sh ID [BUILD]
# Exits 0 only when eqy proves every partition equivalent.

set -u

ROOT=$(cd "$(dirname "$0")/../.." && pwd)
ID=${1:?usage: prove_equivalent.sh ID [BUILD]}
BUILD=${2:-build/mut/eqy}
CONFIG="$ROOT/dv/mutants/eqy/$ID.eqy"
TABLE="$ROOT/dv/mutants/mutants.tsv"
LIMIT=${EQY_TIMEOUT:-900}

fail() {
  echo "prove $ID: FAIL, $*"
  exit 1
}

[ -f "$CONFIG" ] || fail "no eqy configuration $CONFIG"

# Take a row's own limit from its configuration unless EQY_TIMEOUT is set
own=$(sed -n 's/^# limit \([0-9][0-9]*\) s$/\1/p' "$CONFIG" | head -n 1)
[ -n "$own" ] && [ -z "${EQY_TIMEOUT:-}" ] && LIMIT=$own
command -v eqy >/dev/null || fail "eqy is not installed"

# Find the row
row=$(awk -F'\t' -v id="$ID" '$1 == id' "$TABLE")
[ -n "$row" ] || fail "no row $ID in the mutant table"
file=$(cut -f3 <<<"$row")
line=$(cut -f4 <<<"$row")
echo "prove $ID: $file:$line"

# Copy the design twice and mutate the gate copy
case $BUILD in
  /*) work="$BUILD/$ID" ;;
  *) work="$ROOT/$BUILD/$ID" ;;
esac
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
cp -r "$ROOT/rtl" "$work/gold/rtl"
cp -r "$ROOT/rtl" "$work/gate/rtl"

# Copy the proof's own reader modules, and the shared ones that its configuration
# names, which both designs read unchanged
for extra in "$ROOT/dv/mutants/eqy/"*.sv; do
  name=$(basename "$extra")
  case $name in
    "${ID}"_*.sv) cp "$extra" "$work/" ;;
    *) grep -qw "$name" "$CONFIG" && cp "$extra" "$work/" ;;
  esac
done
ROW="$row" python3 - "$work/gate" <<'EOF' || fail "mutant line does not match the table"
import os, pathlib, sys
fields = os.environ["ROW"].split("\t")
path = pathlib.Path(sys.argv[1]) / fields[2]
lines = path.read_text().splitlines(keepends=True)
index = int(fields[3]) - 1
if index >= len(lines) or lines[index].strip() != fields[6]:
    # Follow a line that edits above it have moved, if its text is still unique, as
    # the runner does
    matches = [i for i, text in enumerate(lines) if text.strip() == fields[6]]
    if len(matches) != 1:
        sys.exit(1)
    index = matches[0]
    print(f"prove {fields[0]}: line moved from {fields[3]} to {index + 1}")
indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + fields[7] + "\n"
path.write_text("".join(lines))
EOF
if diff -q "$work/gold/$file" "$work/gate/$file" >/dev/null; then
  fail "gate copy is identical to gold"
fi
echo "prove $ID: mutant applied to $work/gate"

# Run eqy and require a full proof
echo "prove $ID: running eqy (limit $LIMIT s)"
cd "$work" || fail "no work folder"
timeout "$LIMIT" eqy -j "${EQY_JOBS:-4}" -f -d eqy "$CONFIG" >eqy.log 2>&1
rc=$?
proved=$(grep -c "Successfully proved equivalence of partition" eqy.log)
echo "prove $ID: eqy exit status $rc, $proved partitions proved"
grep -E "Failed to prove|ERROR" eqy.log | sed "s/^/prove $ID: /"
[ "$rc" -eq 124 ] && fail "eqy timed out after $LIMIT s"
[ "$rc" -eq 0 ] || fail "eqy exit status $rc (log $work/eqy.log)"
[ -f eqy/PASS ] || fail "eqy left no PASS status"
grep -q "Successfully proved designs equivalent" eqy.log || fail "no equivalence summary in the log"
if grep -q "Failed to prove" eqy.log; then
  fail "an unproven partition"
fi
echo "prove $ID: PASS, equivalent"
