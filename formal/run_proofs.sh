#!/usr/bin/env bash
# Run formal proof tasks

set -u
if [ $# -lt 4 ] || { [ "$3" != ci ] && [ "$3" != full ]; }; then
  echo "usage: run_proofs.sh OUT_DIR JOBS ci|full FILE.sby..." >&2
  exit 2
fi

# Tasks named *_full run only in the full set, every other task in both
out_dir=$(mkdir -p "$1" && cd "$1" && pwd)
jobs=$2
set_name=$3
shift 3
sby=${SBY:-sby}

if ! command -v "$sby" > /dev/null; then
  echo "FAIL  $sby not found"
  exit 1
fi

# Run one task in its own work folder, so that the time limit of the .sby file holds per task
run_task() {
  local file=$1 task=$2
  local name work log start elapsed verdict
  name="$(basename "$file" .sby)_$task"
  work="$out_dir/$name"
  log="$out_dir/$name.log"
  start=$(date +%s)
  (cd "$(dirname "$file")" && TMPDIR=/tmp timeout --kill-after=10 "$wall_limit" \
    "$sby" -f -d "$work" "$(basename "$file")" "$task") > "$log" 2>&1
  elapsed=$(( $(date +%s) - start ))
  verdict=$(head -n 1 "$work/status" 2>/dev/null | cut -d ' ' -f 1)
  verdict=${verdict:-ERROR}
  echo "$verdict $elapsed" > "$out_dir/$name.result"
  if [ "$verdict" = PASS ]; then
    echo "PASS  $name ($elapsed s)"
  else
    echo "FAIL  $name ($elapsed s): $verdict, see $log"
  fi
}
export -f run_task

# Stop a task that outlives its own time limit, which the full set may raise past an hour
if [ "$set_name" = full ]; then
  wall_limit=14400
else
  wall_limit=1200
fi
export out_dir sby wall_limit

# List every task of every file
list=()
skipped=()
for file in "$@"; do
  if [ ! -f "$file" ]; then
    echo "FAIL  $file not found"
    exit 1
  fi
  tasks=$(cd "$(dirname "$file")" && "$sby" --dumptasks "$(basename "$file")")
  if [ -z "$tasks" ]; then
    echo "FAIL  $file lists no task"
    exit 1
  fi
  for task in $tasks; do
    rm -f "$out_dir/$(basename "$file" .sby)_$task.result"
    if [ "$set_name" = ci ] && [[ $task == *_full ]]; then
      skipped+=("$(basename "$file" .sby)_$task")
      continue
    fi
    list+=("$file" "$task")
  done
done

if [ ${#skipped[@]} -gt 0 ]; then
  echo "Left to make formal-full: ${skipped[*]}"
fi
if [ ${#list[@]} -eq 0 ]; then
  echo "FAIL  no proof task to run"
  exit 1
fi
echo "Running $(( ${#list[@]} / 2 )) proof tasks ($set_name set), $jobs at a time, logs in $out_dir"
printf '%s\n' "${list[@]}" | xargs -d '\n' -n 2 -P "$jobs" bash -c 'run_task "$1" "$2"' _

# Count the verdicts
pass=0
fail=0
for (( index = 0; index < ${#list[@]}; index += 2 )); do
  name="$(basename "${list[index]}" .sby)_${list[index + 1]}"
  if [ "$(cut -d ' ' -f 1 "$out_dir/$name.result" 2>/dev/null)" = PASS ]; then
    pass=$((pass + 1))
  else
    fail=$((fail + 1))
  fi
done
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
