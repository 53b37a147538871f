#!/usr/bin/env bash
# =============================================================================
# run.sh : run the proof tasks side by side and tally them
# =============================================================================
# Arguments are proof tasks as FILE:TASK, FILE naming a .sby file of formal/.
set -uo pipefail
cd "$(dirname "$0")/.."

build=$(pwd)/${FORMAL_BUILD:-build/make/formal}
jobs=${JOBS:-$(nproc)}
export build

run_proof() {
  local proof=$1 file task dir start status mode depth sizes kind
  file=${proof%%:*}
  task=${proof#*:}
  dir=$build/${file}_$task
  start=$(date +%s)
  if (cd formal && sby -f -d "$dir" "$file.sby" "$task") >"$dir.log" 2>&1; then
    status=PASS
  else
    status=FAIL
  fi
  mode=$(sed -n 's/^mode //p' "$dir/config.sby" 2>/dev/null)
  depth=$(sed -n 's/^depth //p' "$dir/config.sby" 2>/dev/null)
  sizes=$(grep -o -e '-G [A-Za-z]*=[0-9]*' "$dir/model/design.ys" 2>/dev/null |
    sed 's/-G //' | paste -s -d ' ')
  case "$mode" in
    prove) kind="unbounded by k-induction of depth $depth" ;;
    cover) kind="bounded cover to depth $depth" ;;
    *) kind="no result" ;;
  esac
  {
    echo "$status $file $task: $kind, $sizes, $(($(date +%s) - start)) s"
    [ $status = PASS ] || grep -E 'failed assertion|unreached|ERROR|DONE' "$dir.log" | tail -n 5
  } >"$dir.result"
}
export -f run_proof

rm -rf "$build"
mkdir -p "$build"
printf '%s\n' "$@" | xargs -d '\n' -n 1 -P "$jobs" bash -c 'run_proof "$1"' run

pass=0
fail=0
for proof in "$@"; do
  result=$build/${proof/:/_}.result
  if [ -f "$result" ]; then cat "$result"; else echo "FAIL $proof: no result"; fi
  if grep -q '^PASS' "$result" 2>/dev/null; then
    pass=$((pass + 1))
  else
    fail=$((fail + 1))
  fi
done
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
