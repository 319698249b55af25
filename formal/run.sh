#!/usr/bin/env bash
# Formal proof runner

set -u

list=${1:?usage: formal/run.sh LIST BUILD_DIR [JOBS]}
out=${2:?usage: formal/run.sh LIST BUILD_DIR [JOBS]}
jobs=${3:-$(nproc)}
open_list=formal/open.txt

# Check the tools before any run starts
for tool in sby yosys yosys-smtbmc timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "formal: $tool not found"
    exit 1
  fi
done
if [ ! -f "$list" ]; then
  echo "formal: task list $list not found"
  exit 1
fi

# Count the tasks, so that an empty list never ends in a pass line
count_tasks() {
  grep -cv -e '^[[:space:]]*$' -e '^[[:space:]]*#' "$1"
}
tasks=$(count_tasks "$list")
if [ "$tasks" -eq 0 ]; then
  if [ "$list" = "$open_list" ]; then
    echo "formal: $list names no open task, so no proof was run"
    exit 0
  fi
  echo "formal: task list $list names no task"
  exit 1
fi

mkdir -p "$out"
rm -f "$out"/*.result

# Run one task under its time limit and record its status
run_one() {
  local name=$1 file=$2 task=$3 limit=$4
  local start end status rc
  start=$(date +%s)
  echo "formal: $name started (limit $limit s)"
  timeout -k 30 "$limit" sby -f -d "$out/$name" "$file" "$task" > "$out/$name.log" 2>&1
  rc=$?
  end=$(date +%s)
  status=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$out/$name.log" | tail -n 1)
  if [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
    status=TIMEOUT
  fi
  if [ "$rc" -eq 0 ] && [ "$status" = PASS ]; then
    echo "formal: $name passed in $((end - start)) s"
  else
    echo "formal: $name FAILED with ${status:-no status} in $((end - start)) s (see $out/$name.log)"
  fi
  echo "$name ${status:-NONE} $rc $((end - start))" > "$out/$name.result"
}

started=$(date +%s)
running=0
while read -r name file task limit _; do
  case "$name" in ''|\#*) continue ;; esac
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
  run_one "$name" "$file" "$task" "$limit" &
  running=$((running + 1))
done < "$list"
wait

# Summarize, and fail on anything but a pass
failed=0
count=0
while read -r name file task limit _; do
  case "$name" in ''|\#*) continue ;; esac
  count=$((count + 1))
  if ! grep -q "^$name PASS 0 " "$out/$name.result" 2> /dev/null; then
    failed=$((failed + 1))
    echo "formal: $name did not pass ($(cut -d' ' -f2 "$out/$name.result" 2> /dev/null || echo NONE))"
  fi
done < "$list"
echo "formal: $((count - failed)) of $count passed in $(($(date +%s) - started)) s with $jobs parallel runs"

# Name the open tasks that this run does not prove
if [ "$list" != "$open_list" ] && [ ! -f "$open_list" ]; then
  echo "formal: open task list $open_list not found"
  failed=$((failed + 1))
elif [ "$list" != "$open_list" ] && [ "$(count_tasks "$open_list")" -eq 0 ]; then
  echo "formal: $open_list names no open task"
elif [ "$list" != "$open_list" ]; then
  echo "formal: open tasks not run here (make formal-open runs them)"
  while read -r name file task limit reason; do
    case "$name" in ''|\#*) continue ;; esac
    echo "formal:   $name: $reason"
  done < "$open_list"
fi
[ "$failed" -eq 0 ]
