#!/usr/bin/env bash
# Runs every proof under formal/ and fails unless each one passes
set -u

cd "$(dirname "$0")"
export out=../build/formal
jobs=${FORMAL_JOBS:-2}
mkdir -p "$out"

for tool in sby yosys yosys-abc bitwuzla timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL $tool not found"
    exit 1
  fi
done

# Only a clean exit with a PASS verdict counts, never UNKNOWN or a time-out.
# Each .sby file gives its own time limit in a "# limit <seconds> s" line,
# which FORMAL_TIMEOUT overrides.
prove() {
  local sby_file=$1
  local task=$2
  local run=${sby_file%.sby}${task:+_$task}
  local start=$SECONDS
  local limit
  local code
  limit=${FORMAL_TIMEOUT:-$(sed -n 's/^# limit \([0-9]*\) s$/\1/p' "$sby_file")}
  if [ -z "$limit" ]; then
    echo "FAIL $run (no time limit in $sby_file)"
    return
  fi
  timeout "$limit" sby -f -d "$out/$run" "$sby_file" $task > "$out/$run.log" 2>&1
  code=$?
  if [ "$code" -eq 0 ] && grep -q 'DONE (PASS, rc=0)' "$out/$run.log"; then
    echo "PASS $run ($((SECONDS - start)) s)"
  else
    echo "FAIL $run ($((SECONDS - start)) s, exit $code, log $out/$run.log)"
  fi
}
export -f prove

# Longest limit first, so the slowest proof overlaps the others
by_limit() {
  local sby_file
  for sby_file in ldw_*.sby; do
    echo "$(sed -n 's/^# limit \([0-9]*\) s$/\1/p' "$sby_file") $sby_file"
  done | sort -rn | awk '{ print $NF }'
}

runs=()
for sby_file in $(by_limit); do
  tasks=$(sby --dumptasks "$sby_file") || tasks=ERROR
  set -- $tasks
  [ $# -gt 0 ] || set -- ""
  for task in "$@"; do
    runs+=("$sby_file $task")
  done
done

printf '%s\n' "${runs[@]}" | xargs -P "$jobs" -L 1 bash -c 'prove "$0" "${1:-}"' \
  | tee "$out/summary.txt"

passed=$(grep -c '^PASS' "$out/summary.txt")
failed=$((${#runs[@]} - passed))
echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
