#!/usr/bin/env bash
# Formal proof runner

set -u

out=${1:?usage: formal/run.sh BUILD_DIR [JOBS]}
jobs=${2:-$(nproc)}

# Proofs and cover runs, longest first, one per line: name, file, task
runs="
um_jobq_cover formal/cover/um_jobq_cover.sby cover
um_jobq_window formal/um_jobq_order.sby window
um_jobq_count formal/um_jobq_order.sby count
um_jobq_order0 formal/um_jobq_order.sby order0
um_jobq_order1 formal/um_jobq_order.sby order1
um_jobq_tag0 formal/um_jobq_order.sby tag0
um_jobq_tag1 formal/um_jobq_order.sby tag1
um_jobq_flight formal/um_jobq_order.sby flight
um_jobq_burst formal/um_jobq_order.sby burst
um_jobq_assembly formal/um_jobq_order.sby assembly
um_jobq_table formal/um_jobq_order.sby table
um_jobq_fetch formal/um_jobq_order.sby fetch
um_jobq_check formal/um_jobq_order.sby check
um_jobq_queue0 formal/um_jobq_order.sby queue0
um_jobq_queue1 formal/um_jobq_order.sby queue1
um_jobq_handout formal/um_jobq_order.sby handout
um_jobq_hint formal/um_jobq_order.sby hint
um_jobq_props formal/um_jobq_order.sby props
um_jobq_room formal/um_jobq_order.sby room
um_alloc formal/um_alloc.sby prove
um_alloc_cover formal/cover/um_alloc_cover.sby cover
"

# Check the tools before any run starts
for tool in sby yosys yosys-smtbmc; do
  if ! command -v "$tool" > /dev/null; then
    echo "formal: $tool not found"
    exit 1
  fi
done

mkdir -p "$out"
rm -f "$out"/*.result

# Run one task and record its status line from the summary
run_one() {
  local name=$1 file=$2 task=$3
  local start end status
  start=$(date +%s)
  echo "formal: $name started"
  sby -f -d "$out/$name" "$file" "$task" > "$out/$name.log" 2>&1
  local rc=$?
  end=$(date +%s)
  status=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$out/$name.log" | tail -n 1)
  if [ "$rc" -eq 0 ] && [ "$status" = PASS ]; then
    echo "formal: $name passed in $((end - start)) s"
  else
    echo "formal: $name FAILED with ${status:-no status} in $((end - start)) s (see $out/$name.log)"
  fi
  echo "$name ${status:-NONE} $rc $((end - start))" > "$out/$name.result"
}

started=$(date +%s)
running=0
while read -r name file task; do
  [ -n "$name" ] || continue
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
  run_one "$name" "$file" "$task" &
  running=$((running + 1))
done <<< "$runs"
wait

# Summarize, and fail on anything but a pass
failed=0
count=0
while read -r name file task; do
  [ -n "$name" ] || continue
  count=$((count + 1))
  if ! grep -q "^$name PASS 0 " "$out/$name.result" 2> /dev/null; then
    failed=$((failed + 1))
  fi
done <<< "$runs"
echo "formal: $((count - failed)) of $count passed in $(($(date +%s) - started)) s with $jobs parallel runs"
[ "$failed" -eq 0 ]
