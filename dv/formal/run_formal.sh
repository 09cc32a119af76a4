#!/usr/bin/env bash
# Formal proof suite

set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
out=${FORMAL_OUT:-$root/build/formal}
default_limit=${FORMAL_LIMIT:-300}
jobs=${JOBS:-4}

# Proofs with a limit of their own: name, sby file, task and limit in seconds, the
# longest first. Each limit is at least three times the time that the proof took on
# a loaded machine. A task of a .sby file that the list leaves out runs after them
# with the default limit.
proofs=(
  "zoom_k1 zoom.sby k1 8400"
  "zoom_k2 zoom.sby k2 8400"
  "sched_bound_induct sched_bound.sby induct 3600"
  "sched_bound_two sched_bound.sby two 5100"
  "sched_bound_one sched_bound.sby one 3300"
  "agen_n256 agen.sby n256 1200"
  "seq_n64 seq.sby n64_bmc 1800"
  "persist_update persist.sby update 1500"
  "dma_burst dma.sby burst 900"
  "queue_order queue.sby order 900"
  "queue_kept queue.sby kept 600"
  "sched_bound_cover sched_bound.sby cover 600"
  "agen_n128 agen.sby n128 600"
  "queue_conserve queue.sby conserve 300"
  "dma_cover dma.sby cover 300"
  "dma_outstanding dma.sby outstanding 300"
  "seq_n64_cover seq.sby n64_cover 300"
  "agen_n16w14 agen.sby n16w14 400"
  "agen_n16w12 agen.sby n16w12 400"
  "agen_n16 agen.sby n16 400"
  "agen_n32_cover agen.sby n32_cover 300"
  "agen_n64w14 agen.sby n64w14 400"
  "agen_n64w14_cover agen.sby n64w14_cover 300"
  "agen_n64_cover agen.sby n64_cover 300"
  "agen_n64 agen.sby n64 400"
  "agen_n32w12_cover agen.sby n32w12_cover 300"
  "agen_n16w12_cover agen.sby n16w12_cover 300"
  "agen_n32w14 agen.sby n32w14 400"
  "agen_n16_cover agen.sby n16_cover 300"
  "agen_n32w12 agen.sby n32w12 400"
  "agen_n32 agen.sby n32 400"
  "dma_outstanding_cover dma.sby outstanding_cover 300"
  "persist_update_cover persist.sby update_cover 300"
  "agen_n128_cover agen.sby n128_cover 300"
  "agen_n256_cover agen.sby n256_cover 300"
  "queue_cover queue.sby cover 300"
  "zoom_cover zoom.sby cover 300"
)

usage() {
  echo "usage: run_formal.sh [--list | --only NAME[,NAME...] | --report]"
  exit 2
}

# Tasks of a .sby file, one a line
sby_tasks() {
  awk '/^\[/ { inside = ($0 == "[tasks]"); next }
    inside && NF { sub(/:.*/, ""); for (i = 1; i <= NF; i++) print $i }' "$1"
}


mode=all
only=
case "${1:-}" in
  "") ;;
  --list) mode=list ;;
  --report) mode=report ;;
  --only)
    mode=only
    only=${2:-}
    [ -n "$only" ] || usage
    ;;
  *) usage ;;
esac

# Add every task that the list leaves out, named after its file and task
listed_count=${#proofs[@]}
for file in "$here"/*.sby; do
  base=$(basename "$file" .sby)
  while read -r task; do
    found=no
    for entry in "${proofs[@]:0:$listed_count}"; do
      set -- $entry
      if [ "$2" = "$base.sby" ] && [ "$3" = "$task" ]; then
        found=yes
      fi
    done
    [ $found = yes ] || proofs+=("${base}_$task $base.sby $task $default_limit")
  done < <(sby_tasks "$file")
done

# Print the proof names in start order
if [ "$mode" = list ]; then
  for entry in "${proofs[@]}"; do
    set -- $entry
    echo "$1"
  done
  exit 0
fi

# Name the tasks that run with the default limit and fail on listed tasks that no
# sby file holds
check_list() {
  local bad=0 index=0
  for entry in "${proofs[@]}"; do
    set -- $entry
    index=$((index + 1))
    if [ $index -gt "$listed_count" ]; then
      echo "formal: task $3 of $2 is not in the list of run_formal.sh, so it has the default limit of $4 s"
    elif [ ! -f "$here/$2" ] || ! sby_tasks "$here/$2" | grep -qx "$3"; then
      echo "formal: ERROR proof $1 names task $3 of $2, which does not exist"
      bad=1
    fi
  done
  return $bad
}

# Count the results of every listed proof; a missing result is a failure
report() {
  local passed=0 failed=0 result
  for entry in "${proofs[@]}"; do
    set -- $entry
    result=$(cat "$out/$1.result" 2>/dev/null || echo "no result")
    if [ "$result" = PASS ]; then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
      echo "formal failed: $1 ($result)"
    fi
  done
  echo "formal: times against their limits, the longest first"
  for entry in "${proofs[@]}"; do
    set -- $entry
    cat "$out/$1.time" 2>/dev/null
  done | sort -k2,2nr | awk '{ printf "  %-24s %5d s of %5d s, %s\n", $1, $2, $3, $4 }'
  check_list || failed=$((failed + 1))
  echo "formal: $passed passed, $failed failed"
  [ $failed -eq 0 ]
}

if [ "$mode" = report ]; then
  report
  exit
fi

for tool in sby yosys timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "formal: $tool not found"
    echo "formal: 0 passed, ${#proofs[@]} failed"
    exit 1
  fi
done

mkdir -p "$out"
out=$(cd "$out" && pwd)

# Run one proof and classify it; anything but a clean PASS is a failure
run_one() {
  local name=$1 file=$2 task=$3 own_limit=${4:-$default_limit}
  local dir=$out/$name
  local start rc verdict status seconds
  rm -f "$out/$name.result" "$out/$name.summary"
  start=$(date +%s)
  echo "formal $name: running ($file $task, limit $own_limit s)"
  (cd "$here" && timeout "$own_limit" sby -f -d "$dir" "$file" "$task") > "$out/$name.log" 2>&1
  rc=$?
  seconds=$(($(date +%s) - start))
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
  echo "$name $seconds $own_limit $verdict" > "$out/$name.time"
  echo "formal $name: $verdict ($seconds s of $own_limit s)"
  if [ "$verdict" != PASS ]; then
    if grep -qE 'failed assertion|unreached' "$out/$name.summary"; then
      grep -E 'failed assertion|unreached|counterexample' "$out/$name.summary" | head -n 5 | sed 's/^/  /'
    else
      tail -n 5 "$out/$name.log" | sed 's/^/  /'
    fi
  fi
}

# Run the chosen proofs
if [ "$mode" = only ]; then
  status=0
  for name in ${only//,/ }; do
    found=no
    for entry in "${proofs[@]}"; do
      set -- $entry
      if [ "$1" = "$name" ]; then
        found=yes
        run_one $entry
        [ "$(cat "$out/$name.result")" = PASS ] || status=1
      fi
    done
    if [ $found = no ]; then
      echo "formal: ERROR no proof $name in the list"
      status=1
    fi
  done
  exit $status
fi

# Run every proof, a few at a time, then count them
rm -f "$out"/*.result "$out"/*.summary "$out"/*.time
for entry in "${proofs[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_one $entry &
done
wait
report
