#!/usr/bin/env bash
# usage: formal/run.sh [BUILD_DIR] [JOBS]
set -uo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
out="$(realpath -m "${1:-$here/../build/formal}")"
jobs="${2:-$(nproc)}"
limit="${FORMAL_TIMEOUT:-120}"

mkdir -p "$out"
rm -f "$out"/*.status

# one run per task of every harness
prove() {
  local name=$1 task=$2
  local folder="$out/${name}_${task}" start end code status own task_limit=$limit
  local args=(-f -d "$folder" "$name.sby")
  [ "$task" = prove ] || args+=("$task")
  # a harness may set a longer limit with its own timeout option
  own="$(sed -n 's/^timeout[[:space:]]\+\([0-9]\+\)[[:space:]]*$/\1/p' "$here/$name/$name.sby" | head -n 1)"
  if [ -n "$own" ] && [ "$own" -gt "$task_limit" ]; then
    task_limit=$own
  fi
  start=$(date +%s%N)
  (cd "$here/$name" && timeout "$task_limit" sby "${args[@]}" >"$folder.log" 2>&1)
  code=$?
  end=$(date +%s%N)
  case $code in
    0) status=PASS ;;
    124) status=TIMEOUT ;;
    *)
      status="$(grep -o 'DONE ([A-Z]*' "$folder.log" | tail -1 | cut -c7-)"
      status=${status:-ERROR}
      ;;
  esac
  echo "$name $task $status $(((end - start) / 1000000))" >"$folder.status"
}

runs=()
started=$(date +%s)
for sby_file in "$here"/*/*.sby; do
  name="$(basename "$sby_file" .sby)"
  tasks="$(cd "$(dirname "$sby_file")" && sby --dumptasks "$name.sby")"
  for task in ${tasks:-prove}; do
    runs+=("$name $task")
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
      wait -n
    done
    prove "$name" "$task" &
  done
done
wait

# results
failed=0
printf '%-10s %-8s %-8s %8s\n' harness task result seconds
for run in "${runs[@]}"; do
  read -r name task <<<"$run"
  read -r _ _ status millis <<<"$(cat "$out/${name}_${task}.status" 2>/dev/null || echo "- - ERROR 0")"
  printf '%-10s %-8s %-8s %6d.%d\n' "$name" "$task" "$status" $((millis / 1000)) $((millis % 1000 / 100))
  [ "$status" = PASS ] || failed=1
done
echo "time $(($(date +%s) - started)) s"
if [ "$failed" -ne 0 ]; then
  echo "formal: fail"
  exit 1
fi
echo "formal: pass"
