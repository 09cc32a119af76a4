#!/usr/bin/env bash
# Formal proof suite

set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
out=${FORMAL_OUT:-$root/build/formal}
limit=${FORMAL_LIMIT:-300}
jobs=${JOBS:-4}

# Proofs: name, sby file, task and an optional limit in seconds; the long ones go first
proofs=(
  "sched_bound_induct sched_bound.sby induct 1800"
  "agen_n16 agen.sby n16"
  "agen_n32 agen.sby n32"
  "agen_n16w12 agen.sby n16w12"
  "agen_n32w12 agen.sby n32w12"
  "agen_n16w14 agen.sby n16w14"
  "agen_n32w14 agen.sby n32w14"
  "agen_n64w14 agen.sby n64w14"
  "agen_n64 agen.sby n64"
  "agen_n128 agen.sby n128"
  "agen_n256 agen.sby n256"
  "agen_n16_cover agen.sby n16_cover"
  "agen_n32_cover agen.sby n32_cover"
  "agen_n64_cover agen.sby n64_cover"
  "agen_n128_cover agen.sby n128_cover"
  "agen_n256_cover agen.sby n256_cover"
  "agen_n64w14_cover agen.sby n64w14_cover"
  "seq_n64 seq.sby n64_bmc"
  "seq_n64_cover seq.sby n64_cover"
  "queue_order queue.sby order"
  "queue_kept queue.sby kept"
  "queue_conserve queue.sby conserve"
  "queue_cover queue.sby cover"
  "sched_bound_one sched_bound.sby one"
  "sched_bound_two sched_bound.sby two"
  "sched_bound_cover sched_bound.sby cover"
  "dma_burst dma.sby burst"
  "dma_outstanding dma.sby outstanding"
  "dma_cover dma.sby cover"
  "dma_outstanding_cover dma.sby outstanding_cover"
)

for tool in sby yosys timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "formal: $tool not found"
    echo "0 passed, ${#proofs[@]} failed"
    exit 1
  fi
done

mkdir -p "$out"
out=$(cd "$out" && pwd)
rm -f "$out"/*.result "$out"/*.summary

# Run one proof and classify it; anything but a clean PASS is a failure
run_one() {
  local name=$1 file=$2 task=$3 own_limit=${4:-$limit}
  local dir=$out/$name
  local start rc verdict status
  start=$(date +%s)
  echo "formal $name: running ($file $task, limit $own_limit s)"
  (cd "$here" && timeout "$own_limit" sby -f -d "$dir" "$file" "$task") > "$out/$name.log" 2>&1
  rc=$?
  status=$(awk '{print $1}' "$dir/status" 2>/dev/null)
  if [ $rc -eq 0 ] && [ "$status" = PASS ]; then
    verdict=PASS
  elif [ $rc -eq 124 ]; then
    verdict=TIMEOUT
  elif [ "$status" = FAIL ]; then
    verdict=FAIL
  elif [ "$status" = UNKNOWN ]; then
    verdict=UNDECIDED
  else
    verdict=ERROR
  fi
  grep 'summary:' "$out/$name.log" | sed 's/^SBY [0-9:]* \[[^]]*\] summary: *//' > "$out/$name.summary"
  echo "$verdict" > "$out/$name.result"
  echo "formal $name: $verdict ($(($(date +%s) - start)) s)"
  if [ "$verdict" != PASS ]; then
    if grep -qE 'failed assertion|unreached' "$out/$name.summary"; then
      grep -E 'failed assertion|unreached|counterexample' "$out/$name.summary" | head -n 5 | sed 's/^/  /'
    else
      tail -n 5 "$out/$name.log" | sed 's/^/  /'
    fi
  fi
}

# Run the proofs a few at a time
for entry in "${proofs[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_one $entry &
done
wait

passed=0
failed=0
for entry in "${proofs[@]}"; do
  set -- $entry
  if [ "$(cat "$out/$1.result" 2>/dev/null)" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    echo "formal failed: $1 ($(cat "$out/$1.result" 2>/dev/null || echo 'no result'))"
  fi
done
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
